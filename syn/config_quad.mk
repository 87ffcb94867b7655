# Tangara-ROC chip readout core flow configuration

# Take every setting of the instance units
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Read the sources of the macro build of tgr_quad
# The nested file lists are followed here. Their define TGR_ASAP7 is already
# set by config.mk.
QUAD_LIST = list() { while read -r word rest; do \
              case "$$word" in -f) list < "$$rest";; *.sv) echo "$$word";; esac; \
            done; }; list < rtl/tgr_quad_asap7.f
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(shell cd $(REPO_ROOT) && $(QUAD_LIST))) \
                       $(REPO_ROOT)/syn/models/fakeram_256x64.v \
                       $(REPO_ROOT)/syn/models/fakeregfile_128x64.v
