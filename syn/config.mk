# Tangara-ROC flow configuration

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME ?= tgr_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Select size
# TGR_SIZE = small shrinks the buffer, the directory ring and the held ring
# to the formal sizes, which takes every array below the macro threshold.
TGR_SIZE ?= full

# Read sources
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter %.sv,$(shell cat $(REPO_ROOT)/rtl/tgr_top.f))) \
                       $(REPO_ROOT)/syn/models/fakeram_256x64.v \
                       $(REPO_ROOT)/syn/models/fakeregfile_128x64.v
export VERILOG_DEFINES = -D TGR_ASAP7
ifeq ($(TGR_SIZE),small)
export VERILOG_DEFINES += -D TGR_SMALL
endif
export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc

# Synthesis
# Hierarchy stays in the slang front end so that the three register copies
# of every voted register survive as separate instances.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
# Leave channels of rows between macros
# With a 2 um halo the 64 hit-buffer macros of tgr_alloc filled the core
# with channels of about 4.5 um and no rows, and buffers inserted over the
# macro field could not be legalized. A 5 um halo leaves channels of about
# 10 um. The row halo keeps rows 3 um from each macro, because a single row
# left in a narrow channel was filled by global placement and could not be
# legalized in tgr_bucket.
export MACRO_PLACE_HALO = 5 5
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3

# Narrow the halo of the link RAM field
# With 5 um around each of its 60 register-file macros, the standard cells of
# tgr_bucket no longer fit the room that the macro placer leaves at the
# placement density (MPL-0065). A 4 um halo leaves them room.
ifeq ($(DESIGN_NAME),tgr_bucket)
export MACRO_PLACE_HALO = 4 4
endif

# Let detailed placement move buffers off macro blocks
# Buffers that placement repair puts on long nets over a block of hit-buffer
# macros can lie more than 27 um, the default search range, from the nearest
# free row. The range only matters for a cell that finds no site within it.
export DETAIL_PLACEMENT_ARGS = -max_displacement {60 60}

# Clock tree
# Buffers every 30 um on the tree's wires. With the default spacing the
# register-file clock pins of tgr_bucket came 150 to 234 ps after its flops,
# and hold repair ran out of buffers.
export CTS_BUF_DISTANCE = 30

# Repair hold with a margin
# Hold is repaired after clock-tree synthesis and after global routing on
# estimated wires, and never after detailed routing. Repaired to 0 ps, the
# routed wires left -3.3 ps at an input flop of tgr_bucket and -1.4 ps on an
# input to output path of tgr_csr.
export HOLD_SLACK_MARGIN = 20

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
