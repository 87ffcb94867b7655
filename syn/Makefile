# Tangara-ROC synthesis and layout

SHELL := bash

REPO := $(abspath ..)
BUILD := $(REPO)/build/syn
NUM_CORES ?= 4

UNITS := tgr_ingress tgr_alloc tgr_bucket tgr_expire tgr_trig \
         tgr_walk tgr_evb tgr_enc tgr_lane tgr_csr \
         tgr_agg_in tgr_agg_src tgr_agg_merge tgr_agg_bond tgr_agg_mode tgr_agg_csr
# Units of tgr_quad outside tgr_top
# These read config_agg.mk, which takes config.mk and replaces the file
# list. config.mk stays as it is, because it is one of the sources in the
# fingerprint of every routed unit.
AGG_UNITS := tgr_agg tgr_agg_in tgr_agg_src tgr_agg_merge tgr_agg_bond tgr_agg_mode tgr_agg_csr
# Units built at the reduced size
# Every unit of tgr_top synthesizes to fewer than 40,000 cells at full
# size. tgr_agg, at about 63,000 cells, is laid out unit by unit instead,
# and one tgr_agg_src stands for all four, which differ only in the source
# number they write. The list is empty.
SMALL_UNITS ?=
FLOOR_UNIT ?= tgr_lane
# Units taken to layout by make pnr
PNR_UNITS ?= $(UNITS)

# Run the flow for one design: $(1) name, $(2) size, $(3) flow targets
ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$$(case " $(AGG_UNITS) " in *" $(1) "*) echo config_agg.mk;; \
    *) case "$(1)" in tgr_quad) echo config_quad.mk;; *) echo config.mk;; esac;; esac) \
  NUM_CORES=$(NUM_CORES) \
  DESIGN_NAME=$(1) TGR_SIZE=$(2) WORK_HOME=$(BUILD)/$(1) \
  LOG_DIR=$(BUILD)/$(1)/logs REPORTS_DIR=$(BUILD)/$(1)/reports \
  RESULTS_DIR=$(BUILD)/$(1)/results OBJECTS_DIR=$(BUILD)/$(1)/objects $(3)

# Design of make synth
# tgr_quad reads config_quad.mk, the macro build of rtl/tgr_quad_asap7.f.
SYNTH_TOP ?= tgr_top
TOP_DIR := $(BUILD)/$(SYNTH_TOP)
NETLIST := $(TOP_DIR)/results/1_2_yosys.v

.PHONY: check-flow synth synth-run synth-timing tmr gl gl-test gl-quad gl-agg gl-quad-test \
        pnr pnr-sta unit-synth unit-ports unit-timing boundary floorplan clean

# Refuse to run without the flow and its tools
check-flow:
	@test -n "$(FLOW_HOME)" || { echo "flow: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "flow: no Makefile in FLOW_HOME ($(FLOW_HOME))"; exit 1; }
	@for tool in yosys openroad iverilog; do \
	  command -v $$tool >/dev/null || { echo "flow: $$tool is not on PATH"; exit 1; }; \
	done

# Synthesize the full-size top or SYNTH_TOP and time it at the slow corner
synth:
	$(MAKE) synth-run
	$(MAKE) synth-timing
	$(MAKE) tmr
	@echo "synth: done, reports in $(TOP_DIR)/reports"

synth-run: check-flow
	@case "$(SYNTH_TOP)" in tgr_top|tgr_quad) ;; *) echo "synth: SYNTH_TOP is tgr_top or tgr_quad"; exit 1;; esac
	@echo "synth: $(SYNTH_TOP) at full size, log in $(TOP_DIR)/logs"
	$(call ORFS,$(SYNTH_TOP),full,synth)

define SYNTH_TIMING_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
puts "cells: [llength [get_cells -hierarchical *]]"
puts "macros: [llength [get_cells -hierarchical -filter {ref_name =~ fake*}]]"
report_design_area
report_worst_slack -max
report_tns
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 3 -fields {fanout net}
puts "Estimate after gate sizing without placement"
repair_design
report_worst_slack -max
report_tns
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 1 -fields {fanout net}
endef
export SYNTH_TIMING_TCL

synth-timing: check-flow
	@test -f $(NETLIST) || { echo "synth: $(NETLIST) is missing"; exit 1; }
	@printf '%s\n' "$$SYNTH_TIMING_TCL" > $(TOP_DIR)/synth_timing.tcl
	$(call ORFS,$(SYNTH_TOP),full,run RUN_SCRIPT=$(TOP_DIR)/synth_timing.tcl RUN_LOG_NAME_STEM=synth_timing)
	grep -v -e "STA-1111" -e "STA-1140" -e "^read_liberty" $(TOP_DIR)/logs/synth_timing.log > $(TOP_DIR)/reports/synth_timing.rpt
	@grep -E "^(cells|macros|worst slack|tns)" $(TOP_DIR)/reports/synth_timing.rpt
	@test $$(grep -c "^worst slack max" $(TOP_DIR)/reports/synth_timing.rpt) -eq 2 || \
	  { echo "synth: timing report is incomplete"; exit 1; }

# Count the flops of every voted register copy
# Every tgr_tmr_reg must keep three copy modules with one flop per bit.
define TMR_AWK
/^module .tgr_tmr_copy/ { name = $$2; sub(/^\\/, "", name); inside = 1; flops[name] = 0; width[name] = 1; next }
inside && /^ *input .*i_value;/ { if (match($$0, /\[[0-9]+:0\]/)) width[name] = substr($$0, RSTART + 1, RLENGTH - 4) + 1 }
inside && /^ *DFF/ { flops[name]++ }
inside && /^endmodule/ { inside = 0 }
END {
  for (name in flops) {
    reg = name; sub(/\.u_copy[0-2]$$/, "", reg); sub(/^tgr_tmr_copy[$$]/, "", reg); copies[reg]++; bits[reg] = width[name]
    if (flops[name] != width[name]) bad[reg] = 1
    total[reg] += flops[name]
  }
  for (reg in copies) {
    ok = (copies[reg] == 3 && !(reg in bad)); if (!ok) fails++
    printf "%-40s %d bits, %d copies, %d flops %s\n", reg, bits[reg], copies[reg], total[reg], ok ? "ok" : "FAILED"
  }
  if (length(copies) == 0) { print "tmr: no tgr_tmr_copy module found"; fails++ }
  print (fails ? "tmr: failed" : "tmr: passed")
}
endef
export TMR_AWK

tmr:
	@test -f $(NETLIST) || { echo "tmr: $(NETLIST) is missing"; exit 1; }
	@awk -f - $(NETLIST) > $(TOP_DIR)/reports/tmr_check.txt <<< "$$TMR_AWK"
	@cat $(TOP_DIR)/reports/tmr_check.txt
	@grep -q "^tmr: passed" $(TOP_DIR)/reports/tmr_check.txt

# Simulate the synthesized netlist from unknown state
gl: check-flow
	bash gl_check.sh

# Simulate the whole netlist of tgr_quad, from make synth SYNTH_TOP=tgr_quad,
# from unknown state
gl-quad: check-flow
	GL_TOP=tgr_quad GL_HARNESS=tb_gl_quad GL_WORK=gl_quad bash gl_check.sh

# Simulate the netlist of tgr_agg from unknown state with its instance side idle
gl-agg: check-flow
	GL_TOP=tgr_agg GL_HARNESS=tb_gl_agg GL_WORK=gl_agg bash gl_check.sh

# Run the smoke test of the top-level testbench on the netlist
gl-test:
	bash gl_test.sh

# Run a test of the tgr_quad bench on the netlist of tgr_agg
# The four tgr_top instances stay RTL. The netlist comes from
# make unit-synth UNITS=tgr_agg. GL_QUAD_TOP = tgr_quad builds the bench
# around the whole netlist instead. That netlist is flat, so the lane probes
# that feed the bench's receiver find no tgr_top to be bound into.
GL_QUAD_TOP ?= tgr_agg

gl-quad-test:
	TEST=$${TEST:-quad_mode_changes} SEED=$${SEED:-116} GL_TOP=$(GL_QUAD_TOP) GL_RTL=rtl/$(GL_QUAD_TOP).sv \
	  GL_BENCH=tb_quad GL_LIST=dv/quad/tb_quad.f GL_WORK=gl_$(GL_QUAD_TOP) bash gl_test.sh

# Write the worst setup slack of every port at the slow corner
# Outputs are timed from registers and macros, inputs to them, and every
# input to output pair on its own. Slack is against the 30 % port budgets,
# so make boundary can add up the connections between units.
define PORTS_TCL
proc write_ports {file_name latency} {
  set starts [all_registers -clock_pins]
  set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
  if {[llength $$macros] > 0} {
    set starts [concat $$starts [get_pins -of_objects $$macros -filter "is_register_clock == 1"]]
  }
  set out [open $$file_name w]
  puts $$out "period [get_property [get_clocks i_clk] period]"
  foreach line $$latency {
    puts $$out $$line
  }

  # Time outputs from registers and macros
  foreach port [all_outputs] {
    set slack([get_full_name $$port]) none
  }
  foreach path [find_timing_paths -from $$starts -to [all_outputs] -corner WC -group_path_count 100000] {
    set slack([get_full_name [get_property $$path endpoint]]) [format %.1f [get_property $$path slack]]
  }
  foreach port [all_outputs] {
    puts $$out "out [get_full_name $$port] $$slack([get_full_name $$port])"
  }

  # Time each input to registers, macros and outputs
  foreach port [all_inputs -no_clocks] {
    set worst none
    foreach path [find_timing_paths -from $$port -corner WC -group_path_count 100000] {
      set end [get_full_name [get_property $$path endpoint]]
      set value [format %.1f [get_property $$path slack]]
      if {[info exists slack($$end)]} {
        puts $$out "thru [get_full_name $$port] $$end $$value"
      } elseif {$$worst == "none" || $$value < $$worst} {
        set worst $$value
      }
    }
    puts $$out "in [get_full_name $$port] $$worst"
  }
  puts $$out end
  close $$out
}

# Read the late arrival of the rising clock edge at a pin
# Pin properties give the worst arrival over all corners, so the arrival
# report of one corner is read instead.
proc pin_latency {pin corner} {
  sta::redirect_string_begin
  sta::report_arrival $$pin -scene $$corner
  set text [sta::redirect_string_end]
  if {![regexp {\(\S+ \^\) r \S+:([-0-9.]+)} $$text match late]} {
    error "no clock arrival at [get_full_name $$pin] at $$corner"
  }
  return $$late
}

# Take the clock latency of the reference flop, the flops and the macros
# The reference is the pin named by the loaded constraints. It is checked
# against the rule of syn/constraint.sdc, because the constraints of a run
# were written out after synthesis and a flop may have been renamed since.
proc clock_latency {sdc_file} {
  set handle [open $$sdc_file]
  set names {}
  foreach {match name} [regexp -all -inline -- {-reference_pin \[get_pins \{([^\}]*)\}\]} [read $$handle]] {
    lappend names $$name
  }
  close $$handle
  set names [lsort -unique $$names]
  if {[llength $$names] != 1} {
    error "[llength $$names] reference pins in $$sdc_file"
  }
  set reference [get_pins [lindex $$names 0]]

  # Sort the register clock pins
  set flops {}
  set first {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_property [get_cells -of_objects $$pin] ref_name]
    if {[string match fake* $$cell]} {
      continue
    }
    lappend flops $$pin
    if {$$first == {} && [string match DFF* $$cell]} {
      set first $$pin
    }
  }
  if {[get_full_name $$first] != [get_full_name $$reference]} {
    error "reference pin [get_full_name $$reference] is not the first flop [get_full_name $$first]"
  }
  set macros [get_pins -quiet -of_objects [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"] -filter "is_register_clock == 1"]

  # Give the arrival of the rising clock edge at each corner
  set lines {}
  foreach corner $$::env(CORNERS) {
    set name [get_full_name $$reference]
    lappend lines [format "latency %s reference %s %.1f" $$corner $$name [pin_latency $$reference $$corner]]
    foreach group {flops macros} {
      set values {}
      foreach pin [set $$group] {
        lappend values [pin_latency $$pin $$corner]
      }
      if {[llength $$values] == 0} {
        lappend lines "latency $$corner $$group none"
        continue
      }
      set values [lsort -real $$values]
      set mean [expr {[tcl::mathop::+ {*}$$values] / [llength $$values]}]
      set last [lindex $$values end]
      lappend lines [format "latency %s %s %.1f %.1f %.1f" $$corner $$group [lindex $$values 0] $$mean $$last]
    }
  }
  return $$lines
}
endef

# Time the routed block at each corner
# The flow's own metrics merge the corners, so the routed design is loaded
# once more with its extracted parasitics and timed corner by corner.
define PNR_CORNERS_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $$::env(RESULTS_DIR)/6_final.spef
foreach corner $$::env(CORNERS) {
  foreach check {max min} {
    set slack [sta::worst_slack -corner $$corner -$$check]
    puts [format "worst slack %s %s %.1f" $$check $$corner $$slack]
  }
  report_checks -path_delay max -corner $$corner -fields {fanout net}
  report_checks -path_delay min -corner $$corner -fields {fanout net}
}

# Count hold buffers and take the clock skew at each corner
puts "hold buffers [llength [get_cells -hierarchical hold*]]"
puts "macros [llength [get_cells -hierarchical -filter {ref_name =~ fake*}]]"
foreach corner $$::env(CORNERS) {
  report_clock_skew -hold -scenes $$corner
}
$(PORTS_TCL)
set latency [clock_latency $$::env(RESULTS_DIR)/6_final.sdc]
puts [join $$latency \n]
write_ports $$::env(REPORTS_DIR)/6_ports.rpt $$latency
endef
export PNR_CORNERS_TCL

# Time the ports of a synthesized unit before placement
define SYNTH_PORTS_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
$(PORTS_TCL)
set latency [clock_latency $$::env(RESULTS_DIR)/1_synth.sdc]
puts [join $$latency \n]
write_ports $$::env(REPORTS_DIR)/1_ports.rpt $$latency
endef
export SYNTH_PORTS_TCL

# Fail unless report $(1) gives the latencies at both corners
LATENCY_CHECK = for corner in WC BC; do for group in reference flops macros; do \
  grep -q "^latency $$corner $$group " $(1) || { echo "$(2): $(1) has no $$group latency at $$corner"; exit 1; }; \
  done; done

# Time the routed units and copy their port reports into syn/ports
# Every copy carries the fingerprint of the unit's sources. A source that
# changed after the unit was synthesized stops the copy, because the layout
# no longer matches the fingerprint.
pnr-sta: check-flow
	@mkdir -p $(BUILD) ports
	@printf '%s\n' "$$PNR_CORNERS_TCL" > $(BUILD)/pnr_corners.tcl
	@for unit in $(PNR_UNITS); do \
	  size=$$(case " $(SMALL_UNITS) " in *" $$unit "*) echo small;; *) echo full;; esac); \
	  echo "pnr-sta: $$unit"; \
	  ports=$(BUILD)/$$unit/reports/6_ports.rpt; \
	  rm -f $$ports; \
	  $(call ORFS,$$unit,$$size,run RUN_SCRIPT=$(BUILD)/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners) > /dev/null || exit 1; \
	  report=$(BUILD)/$$unit/reports/6_corners.rpt; \
	  grep -v -e "STA-1111" -e "STA-1140" -e "^read_liberty" $(BUILD)/$$unit/logs/6_corners.log > $$report; \
	  grep -E "^worst slack" $$report; \
	  test $$(grep -c "^worst slack" $$report) -eq 4 || { echo "pnr-sta: $$report is incomplete"; exit 1; }; \
	  if grep -qE "^worst slack (max|min) [A-Z]+ -" $$report; then echo "pnr-sta: $$unit has negative slack"; exit 1; fi; \
	  test "$$(tail -1 $$ports 2>/dev/null)" = end || { echo "pnr-sta: $$ports is incomplete"; exit 1; }; \
	  $(call LATENCY_CHECK,$$report,pnr-sta); \
	  $(call LATENCY_CHECK,$$ports,pnr-sta); \
	  grep -E "^latency" $$report; \
	  fingerprint=$$(python3 boundary.py --fingerprint $$unit --since $(BUILD)/$$unit/results/1_1_yosys_canonicalize.rtlil) || exit 1; \
	  { echo "# Generated by make -C syn pnr-sta, which make pnr runs on every routed unit. Do not edit."; \
	    echo "fingerprint $$unit $$fingerprint"; cat $$ports; } > $$ports.new && mv $$ports.new $$ports; \
	  cp $$ports ports/$$unit.rpt; \
	  echo "pnr-sta: port report in $$ports, copied to syn/ports/$$unit.rpt"; \
	done

# Take every unit through the flow to a routed block
# A unit fails on a router violation or on a negative setup or hold slack
# in its metrics or at either corner. Only the router's final count is
# checked, as every unit leaves violations after its first iterations.
pnr: check-flow
	@for unit in $(PNR_UNITS); do \
	  size=$$(case " $(SMALL_UNITS) " in *" $$unit "*) echo small;; *) echo full;; esac); \
	  echo "pnr: $$unit at $$size size, log in $(BUILD)/$$unit/logs"; \
	  $(call ORFS,$$unit,$$size,finish) || exit 1; \
	  metrics="$(BUILD)/$$unit/logs/6_report.json $(BUILD)/$$unit/logs/5_2_route.json"; \
	  for file in $$metrics; do test -f $$file || { echo "pnr: $$file is missing"; exit 1; }; done; \
	  if grep -hE '"[a-z_]+__timing__(setup|hold)__ws[^"]*": *-[0-9]' $$metrics; then \
	    echo "pnr: $$unit has negative slack"; exit 1; fi; \
	  if grep -hE '"[a-z_]+__route__drc_errors": *[1-9]' $$metrics; then \
	    echo "pnr: $$unit has router violations"; exit 1; fi; \
	  $(MAKE) --no-print-directory pnr-sta PNR_UNITS=$$unit || exit 1; \
	  echo "pnr: $$unit passed"; \
	done

# Synthesize every unit alone and list its cells and macros
unit-synth: check-flow
	@mkdir -p $(BUILD)
	@for unit in $(UNITS); do \
	  $(call ORFS,$$unit,full,synth) > $(BUILD)/$$unit.synth.out 2>&1 || { echo "unit-synth: $$unit failed"; exit 1; }; \
	  stat=$(BUILD)/$$unit/reports/synth_stat.txt; \
	  echo "unit-synth: $$unit $$(grep -E ' cells$$' $$stat | tail -1 | awk '{print $$1}') cells," \
	    "$$(grep -E '^ +[0-9]+ .*fake' $$stat | awk '{n += $$1} END {print n + 0}') macros"; \
	done

# Synthesize the units in PORT_UNITS alone and time their ports
# The figures are taken before placement, with no wire load.
PORT_UNITS ?= $(FLOOR_UNIT)

unit-ports: check-flow
	@mkdir -p $(BUILD)
	@printf '%s\n' "$$SYNTH_PORTS_TCL" > $(BUILD)/synth_ports.tcl
	@for unit in $(PORT_UNITS); do \
	  size=$$(case " $(SMALL_UNITS) " in *" $$unit "*) echo small;; *) echo full;; esac); \
	  echo "unit-ports: $$unit at $$size size, log in $(BUILD)/$$unit/logs"; \
	  ports=$(BUILD)/$$unit/reports/1_ports.rpt; \
	  rm -f $$ports; \
	  $(call ORFS,$$unit,$$size,synth) > $(BUILD)/$$unit.synth.out 2>&1 || { echo "unit-ports: $$unit failed synthesis"; exit 1; }; \
	  $(call ORFS,$$unit,$$size,run RUN_SCRIPT=$(BUILD)/synth_ports.tcl RUN_LOG_NAME_STEM=1_ports) > /dev/null || exit 1; \
	  test "$$(tail -1 $$ports 2>/dev/null)" = end || { echo "unit-ports: $$ports is incomplete"; exit 1; }; \
	  $(call LATENCY_CHECK,$$ports,unit-ports); \
	  grep -E "^latency" $$ports; \
	  echo "unit-ports: port report in $$ports"; \
	done

# Time the register and port paths of the synthesized units in PORT_UNITS
# Each kind of path is timed on its own at the slow corner, as synthesized
# and again after gate sizing, with no wire load and an ideal clock.
define UNIT_TIMING_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Collect the start and end pins of register paths
set starts [all_registers -clock_pins]
set ends [all_registers -data_pins]
foreach pin [get_pins -quiet -of_objects [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]] {
  if {[get_property $$pin is_register_clock]} {
    lappend starts $$pin
  } elseif {[get_property $$pin direction] == "input"} {
    lappend ends $$pin
  }
}
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set kinds {}
lappend kinds register [list -from $$starts -to $$ends] input [list -from $$inputs -to $$ends]
lappend kinds output [list -from $$starts -to $$outputs] through [list -from $$inputs -to $$outputs]

# Give the worst slack and the worst path of each kind
proc report_kinds {stage kinds} {
  foreach {kind points} $$kinds {
    set worst none
    foreach path [find_timing_paths {*}$$points -corner WC -group_path_count 1] {
      set value [get_property $$path slack]
      if {$$worst == "none" || $$value < $$worst} {
        set worst $$value
      }
    }
    if {$$worst != "none"} {
      set worst [format %.1f $$worst]
    }
    puts "worst slack $$stage $$kind $$worst"
  }
  foreach {kind points} $$kinds {
    puts "Worst $$kind path $$stage"
    report_checks -path_delay max {*}$$points -corner WC -fields {fanout net}
  }
}

report_kinds synthesized $$kinds
report_checks -path_delay max -from $$starts -to $$ends -corner WC -group_path_count 10 -endpoint_path_count 1 -format end
repair_design
report_kinds sized $$kinds
endef
export UNIT_TIMING_TCL

unit-timing: check-flow
	@mkdir -p $(BUILD)
	@printf '%s\n' "$$UNIT_TIMING_TCL" > $(BUILD)/unit_timing.tcl
	@for unit in $(PORT_UNITS); do \
	  size=$$(case " $(SMALL_UNITS) " in *" $$unit "*) echo small;; *) echo full;; esac); \
	  test -f $(BUILD)/$$unit/results/1_synth.odb || { echo "unit-timing: $$unit is not synthesized, run unit-ports first"; exit 1; }; \
	  echo "unit-timing: $$unit, log in $(BUILD)/$$unit/logs"; \
	  $(call ORFS,$$unit,$$size,run RUN_SCRIPT=$(BUILD)/unit_timing.tcl RUN_LOG_NAME_STEM=1_timing) > /dev/null || exit 1; \
	  report=$(BUILD)/$$unit/reports/1_timing.rpt; \
	  grep -v -e "STA-1111" -e "STA-1140" -e "^read_liberty" $(BUILD)/$$unit/logs/1_timing.log > $$report; \
	  grep -E "^worst slack" $$report; \
	  test $$(grep -c "^worst slack" $$report) -eq 8 || { echo "unit-timing: $$report is incomplete"; exit 1; }; \
	  echo "unit-timing: report in $$report"; \
	done

# Check every connection between units against the port reports
# The routed reports are read from syn/ports, so the check needs no build
# folder. BOUNDARY_STAGE = synth reads the reports of make unit-ports from
# the build folder instead, and BOUNDARY_ARGS can point at other reports.
BOUNDARY_STAGE ?= routed

boundary:
	python3 boundary.py --build $(BUILD) --stage $(BOUNDARY_STAGE) $(BOUNDARY_ARGS)

# Start the smallest unit through floorplan only
floorplan: check-flow
	$(call ORFS,$(FLOOR_UNIT),full,floorplan)

clean:
	rm -rf $(BUILD)
