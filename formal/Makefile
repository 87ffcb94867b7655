# List-path proofs and their simulation twins

ROOT := ..
BUILD := $(ROOT)/build/formal
SIM_DIR := $(BUILD)/sim
PROPERTIES := conservation free_count single_alloc reuse invariants
SIM_SEEDS := 1 2 3 4 5 6 7 8
SIM_CYCLES := 20000
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -O1 --build-jobs 1 -CFLAGS -O1

SOURCES := listpath.sby files.f tgr_formal_listpath.sv $(wildcard $(ROOT)/rtl/*.sv) \
  $(wildcard $(ROOT)/rtl/prim/*.sv)
RESULTS := $(foreach p,$(PROPERTIES),$(BUILD)/$(p).result) $(BUILD)/sva_twins.result

# Count the results of $(1), a missing one as a failure
count_results = passed=0; failed=0; known=0; \
  for result in $(1); do \
    if [ -f $$result ]; then \
      line=$$(cat $$result); \
    else \
      line="FAIL  $$(basename $$result .result)  no result"; \
    fi; \
    echo "formal: $$line"; \
    case "$$line" in \
      PASS*) passed=$$((passed + 1));; \
      KNOWN*) known=$$((known + 1));; \
      *) failed=$$((failed + 1));; \
    esac; \
  done; \
  echo "formal: $$passed passed, $$failed failed$$( [ $$known -eq 0 ] || echo ", $$known known")"; \
  test $$failed -eq 0

.PHONY: all clean

# Run every check, then count results
all:
	@mkdir -p $(BUILD)
	@rm -f $(RESULTS)
	@echo "formal: $(words $(PROPERTIES) $(TRIG_PROPERTIES) $(AGG_PROPERTIES) $(AGG_COVER_TASKS) $(AGG_IN_TASKS) covers $(AGG_IN_KNOWN) $(BUCKET_TASKS)) sby tasks and the Verilator twins, logs in build/formal"
	@$(MAKE) --no-print-directory -k -j2 $(RESULTS) || true
	@$(call count_results,$(RESULTS))

# Prove one property
# A task that ends without a status, or with an undecided one, is a failure.
$(BUILD)/%.result: $(SOURCES)
	@mkdir -p $(BUILD)
	@echo "formal: starting $*"
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/$* listpath.sby $* > $(BUILD)/$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	mode=$$(sed -n 's/^$*: mode //p' listpath.sby); \
	depth=$$(sed -n 's/^$*: depth //p' listpath.sby); \
	engine=$$(sed -n 's/^$*: \(smtbmc\|abc\|btor\) /\1 /p' listpath.sby); \
	status=$$(cut -d' ' -f1 $(BUILD)/$*/status 2>/dev/null); \
	detail="$$mode depth $$depth, $$engine, $$seconds s"; \
	if [ "$$status" = PASS ]; then \
	  echo "PASS  $*  $$detail" > $@; \
	else \
	  where=$$(grep -m1 -o "Assert failed in .*\|Unreached cover statement.*" $(BUILD)/$*/logfile.txt 2>/dev/null); \
	  echo "FAIL  $*  $$detail, status $${status:-none} $$where, see build/formal/$*" > $@; \
	fi; \
	echo "formal: finished $* ($${status:-no status}, $$seconds s)"

# Run the concurrent twins in Verilator
$(BUILD)/sva_twins.result: $(SOURCES) $(ROOT)/dv/formal_sim/tb_formal_sim.sv \
  $(ROOT)/dv/formal_sim/tb_formal_sim.f
	@mkdir -p $(SIM_DIR)
	@echo "formal: building the Verilator twins"
	@start=$$(date +%s); \
	if ! (cd $(ROOT) && verilator $(SIM_FLAGS) --top-module tb_formal_sim \
	      -f dv/formal_sim/tb_formal_sim.f --Mdir build/formal/sim/obj -o tb_formal_sim) \
	      > $(SIM_DIR)/build.log 2>&1; then \
	  echo "FAIL  sva_twins  Verilator build failed, see build/formal/sim/build.log" > $@; \
	  exit 0; \
	fi; \
	failed=""; \
	for seed in $(SIM_SEEDS); do \
	  echo "formal: twins seed $$seed"; \
	  if ! $(SIM_DIR)/obj/tb_formal_sim +seed=$$seed +cycles=$(SIM_CYCLES) \
	       > $(SIM_DIR)/seed_$$seed.log 2>&1 || \
	     ! grep -q "tb_formal_sim: PASS" $(SIM_DIR)/seed_$$seed.log; then \
	    failed="$$failed $$seed"; \
	  fi; \
	done; \
	seconds=$$(( $$(date +%s) - start )); \
	detail="verilator, $(words $(SIM_SEEDS)) seeds of $(SIM_CYCLES) cycles, $$seconds s"; \
	if [ -z "$$failed" ]; then \
	  echo "PASS  sva_twins  $$detail" > $@; \
	else \
	  echo "FAIL  sva_twins  $$detail, failing seeds$$failed, see build/formal/sim" > $@; \
	fi

clean:
	rm -rf $(BUILD)

# Trigger-path proofs and their simulation twin

TRIG_PROPERTIES := decide_order header_order
TRIG_DEEP_PROPERTIES := header_order_deep trailer_bound
TRIG_SIM_DIR := $(BUILD)/trig_sim
TRIG_FILL_SEEDS := 1 2 3 4
TRIG_SOURCES := trigpath.sby trigpath.f tgr_formal_trigpath.sv $(wildcard $(ROOT)/rtl/*.sv) \
  $(wildcard $(ROOT)/rtl/prim/*.sv)
TRIG_RESULTS := $(foreach p,$(TRIG_PROPERTIES),$(BUILD)/trig_$(p).result) \
  $(BUILD)/trig_twins.result
RESULTS += $(TRIG_RESULTS)

# Prove one trigger-path property
$(foreach p,$(TRIG_PROPERTIES) $(TRIG_DEEP_PROPERTIES),$(BUILD)/trig_$(p).result): \
  $(BUILD)/trig_%.result: $(TRIG_SOURCES)
	@mkdir -p $(BUILD)
	@echo "formal: starting trig_$*"
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/trig_$* trigpath.sby $* > $(BUILD)/trig_$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	mode=$$(sed -n 's/^$*: mode //p' trigpath.sby); \
	depth=$$(sed -n 's/^$*: depth //p' trigpath.sby); \
	engine=$$(sed -n 's/^$*: \(smtbmc\|abc\|btor\) /\1 /p' trigpath.sby); \
	status=$$(cut -d' ' -f1 $(BUILD)/trig_$*/status 2>/dev/null); \
	detail="$$mode depth $$depth, $$engine, $$seconds s"; \
	if [ "$$status" = PASS ]; then \
	  echo "PASS  trig_$*  $$detail" > $@; \
	else \
	  where=$$(grep -m1 -o "Assert failed in .*\|failed assertion .*" $(BUILD)/trig_$*/logfile.txt 2>/dev/null); \
	  echo "FAIL  trig_$*  $$detail, status $${status:-none} $$where, see build/formal/trig_$*" > $@; \
	fi; \
	echo "formal: finished trig_$* ($${status:-no status}, $$seconds s)"

# Run the trigger-path twins in Verilator
$(BUILD)/trig_twins.result: $(TRIG_SOURCES) $(ROOT)/dv/formal_sim/tb_formal_trig.sv \
  $(ROOT)/dv/formal_sim/tb_formal_trig.f
	@mkdir -p $(TRIG_SIM_DIR)
	@echo "formal: building the trigger-path twins"
	@start=$$(date +%s); \
	if ! (cd $(ROOT) && verilator $(SIM_FLAGS) --top-module tb_formal_trig \
	      -f dv/formal_sim/tb_formal_trig.f --Mdir build/formal/trig_sim/obj -o tb_formal_trig) \
	      > $(TRIG_SIM_DIR)/build.log 2>&1; then \
	  echo "FAIL  trig_twins  Verilator build failed, see build/formal/trig_sim/build.log" > $@; \
	  exit 0; \
	fi; \
	failed=""; \
	for seed in $(SIM_SEEDS); do \
	  echo "formal: trigger twins seed $$seed"; \
	  if ! $(TRIG_SIM_DIR)/obj/tb_formal_trig +seed=$$seed +cycles=$(SIM_CYCLES) \
	       > $(TRIG_SIM_DIR)/seed_$$seed.log 2>&1 || \
	     ! grep -q "tb_formal_trig: PASS" $(TRIG_SIM_DIR)/seed_$$seed.log; then \
	    failed="$$failed $$seed"; \
	  fi; \
	done; \
	for seed in $(TRIG_FILL_SEEDS); do \
	  echo "formal: trigger twins seed $$seed with a full message queue"; \
	  if ! $(TRIG_SIM_DIR)/obj/tb_formal_trig +seed=$$seed +cycles=$(SIM_CYCLES) +fill \
	       > $(TRIG_SIM_DIR)/fill_seed_$$seed.log 2>&1 || \
	     ! grep -q "tb_formal_trig: PASS" $(TRIG_SIM_DIR)/fill_seed_$$seed.log; then \
	    failed="$$failed fill-$$seed"; \
	  fi; \
	done; \
	seconds=$$(( $$(date +%s) - start )); \
	detail="verilator, $(words $(SIM_SEEDS)) seeds and $(words $(TRIG_FILL_SEEDS)) fill seeds of $(SIM_CYCLES) cycles, $$seconds s"; \
	if [ -z "$$failed" ]; then \
	  echo "PASS  trig_twins  $$detail" > $@; \
	else \
	  echo "FAIL  trig_twins  $$detail, failing seeds$$failed, see build/formal/trig_sim" > $@; \
	fi

# Deep proofs, run by make deep only

COVERS := $(shell sed -n 's/^ *f_\([a-z_]*\) : cover.*/\1/p' tgr_formal_listpath.sv)
COVER_RESULT := $(BUILD)/covers.result
COVER_DEPTH := $(BUILD)/covers.depth
DEEP_RESULT := $(BUILD)/conservation_deep.result
DEEP_RESULTS := $(COVER_RESULT) $(DEEP_RESULT) \
  $(foreach p,$(TRIG_DEEP_PROPERTIES),$(BUILD)/trig_$(p).result)

.PHONY: deep

# Run every deep proof, then count results
deep:
	@mkdir -p $(BUILD)
	@rm -f $(DEEP_RESULTS) $(COVER_DEPTH)
	@echo "formal: $(words $(DEEP_RESULTS)) deep tasks, logs in build/formal"
	@$(MAKE) --no-print-directory -k -j2 $(DEEP_RESULTS) || true
	@$(call count_results,$(DEEP_RESULTS))

# Search the list-path covers and note the step of the last one
# Every cover must be reached, and within the depth of single_alloc, so that
# the proofs see the state. A cover that is not reached fails the run with
# the last step that was searched.
$(COVER_RESULT): $(SOURCES)
	@mkdir -p $(BUILD)
	@rm -f $(COVER_DEPTH)
	@echo "formal: searching $(words $(COVERS)) list-path covers"
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/covers listpath.sby covers > $(BUILD)/covers.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	log=$(BUILD)/covers/logfile.txt; \
	status=$$(cut -d' ' -f1 $(BUILD)/covers/status 2>/dev/null); \
	limit=$$(sed -n 's/^covers: depth //p' listpath.sby); \
	alloc_depth=$$(sed -n 's/^single_alloc: depth //p' listpath.sby); \
	searched=$$(sed -n 's/.*Checking cover reachability in step \([0-9][0-9]*\).*/\1/p' $$log 2>/dev/null | tail -n 1); \
	steps=""; missing=""; beyond=""; last=-1; \
	for cover in $(COVERS); do \
	  step=$$(sed -n 's/.*Reached cover statement in step \([0-9][0-9]*\) at .*: f_'$$cover'$$/\1/p' $$log 2>/dev/null | head -n 1); \
	  if [ -z "$$step" ]; then missing="$$missing $$cover"; continue; fi; \
	  steps="$${steps:+$$steps,} $$cover $$step"; \
	  if [ $$step -gt $$last ]; then last=$$step; fi; \
	  if [ $$step -ge $${alloc_depth:-0} ]; then beyond="$$beyond $$cover"; fi; \
	done; \
	engine=$$(sed -n 's/^covers: \(smtbmc\|abc\|btor\) /\1 /p' listpath.sby); \
	detail="cover depth $$limit, $$engine, $$seconds s, steps$${steps:- none}"; \
	if [ "$$status" = PASS ] && [ $$last -ge 0 ] && [ -z "$$missing" ] && [ -z "$$beyond" ]; then \
	  echo "PASS  covers  $$detail" > $@; \
	  echo $$last > $(COVER_DEPTH); \
	elif [ -z "$(strip $(COVERS))" ]; then \
	  echo "FAIL  covers  $$detail, status $${status:-none}, no f_ cover named in tgr_formal_listpath.sv" > $@; \
	elif [ -n "$$missing" ]; then \
	  echo "FAIL  covers  $$detail, status $${status:-none}, unreached$$missing, last step searched $${searched:-none}, see build/formal/covers" > $@; \
	elif [ -n "$$beyond" ]; then \
	  echo "FAIL  covers  $$detail, status $${status:-none}, beyond single_alloc depth $${alloc_depth:-none}:$$beyond" > $@; \
	else \
	  echo "FAIL  covers  $$detail, status $${status:-none}, see build/formal/covers" > $@; \
	fi; \
	echo "formal: finished covers ($${status:-no status}, last cover in step $$last, $$seconds s)"

# Prove conservation through the step of the last cover
# The depth follows the design, so a change of unit latency moves it
# without an edit here.
$(DEEP_RESULT): $(COVER_RESULT)
	@mkdir -p $(BUILD)
	@step=$$(cat $(COVER_DEPTH) 2>/dev/null); \
	if [ -z "$$step" ]; then \
	  echo "FAIL  conservation_deep  no cover depth, see build/formal/covers.result" > $@; \
	  echo "formal: conservation_deep not started, the cover search failed"; \
	  exit 0; \
	fi; \
	depth=$$((step + 1)); \
	echo "formal: last cover in step $$step, starting conservation_deep at depth $$depth"; \
	start=$$(date +%s); \
	sed 's/^conservation_deep: depth .*/conservation_deep: depth '$$depth'/' listpath.sby | \
	  sby -f -d $(BUILD)/conservation_deep -T conservation_deep > $(BUILD)/conservation_deep.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	engine=$$(sed -n 's/^conservation_deep: \(smtbmc\|abc\|btor\) /\1 /p' listpath.sby); \
	status=$$(cut -d' ' -f1 $(BUILD)/conservation_deep/status 2>/dev/null); \
	proved=$$(sed -n 's/^depth //p' $(BUILD)/conservation_deep/config.sby 2>/dev/null); \
	detail="bmc depth $$proved, last cover in step $$step, $$engine, $$seconds s"; \
	if [ "$$status" = PASS ] && [ "$$proved" = "$$depth" ]; then \
	  echo "PASS  conservation_deep  $$detail" > $@; \
	else \
	  where=$$(grep -m1 -o "Assert failed in .*" $(BUILD)/conservation_deep/logfile.txt 2>/dev/null); \
	  echo "FAIL  conservation_deep  $$detail, status $${status:-none} $$where, see build/formal/conservation_deep" > $@; \
	fi; \
	echo "formal: finished conservation_deep ($${status:-no status}, $$seconds s)"

# Merge and bond proofs and their simulation twin

AGG_PROPERTIES := merge bond_1 bond_2 bond_4
AGG_DEEP_PROPERTIES := chain bond_1_deep
AGG_COVER_TASKS := covers_chain covers_bond
AGG_DEEP_COVER_TASKS := covers_deep
AGG_SIM_DIR := $(BUILD)/agg_sim
AGG_SOURCES := aggpath.sby aggpath.f tgr_formal_aggpath.sv $(wildcard $(ROOT)/rtl/tgr_agg*.sv)
AGG_RESULTS := $(foreach p,$(AGG_PROPERTIES) $(AGG_COVER_TASKS),$(BUILD)/agg_$(p).result) \
  $(BUILD)/agg_twins.result
RESULTS += $(AGG_RESULTS)
DEEP_RESULTS += $(foreach p,$(AGG_DEEP_PROPERTIES) $(AGG_DEEP_COVER_TASKS),$(BUILD)/agg_$(p).result)

# Covers of each task and the proof whose depth must reach them
AGG_COVERS_covers_chain := fifo_full:merge merge_full_out:merge merge_pair:merge \
  lane_full_out:chain
AGG_COVERS_covers_bond := lane_pair:bond_1 span_one_lane:bond_1 span_two_lanes:bond_2 \
  span_four_lanes:bond_4
AGG_COVERS_covers_deep := span_three:bond_1_deep

# Prove one merge or bond property
$(foreach p,$(AGG_PROPERTIES) $(AGG_DEEP_PROPERTIES),$(BUILD)/agg_$(p).result): \
  $(BUILD)/agg_%.result: $(AGG_SOURCES)
	@mkdir -p $(BUILD)
	@echo "formal: starting agg_$*"
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/agg_$* aggpath.sby $* > $(BUILD)/agg_$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	mode=$$(sed -n 's/^$*: mode //p' aggpath.sby); \
	depth=$$(sed -n 's/^$*: depth //p' aggpath.sby); \
	engine=$$(sed -n 's/^\(smtbmc\|abc\|btor\) /\1 /p' aggpath.sby); \
	status=$$(cut -d' ' -f1 $(BUILD)/agg_$*/status 2>/dev/null); \
	detail="$$mode depth $$depth, $$engine, $$seconds s"; \
	if [ "$$status" = PASS ]; then \
	  echo "PASS  agg_$*  $$detail" > $@; \
	else \
	  where=$$(grep -m1 -o "Assert failed in .*" $(BUILD)/agg_$*/logfile.txt 2>/dev/null); \
	  echo "FAIL  agg_$*  $$detail, status $${status:-none} $$where, see build/formal/agg_$*" > $@; \
	fi; \
	echo "formal: finished agg_$* ($${status:-no status}, $$seconds s)"

# Search the covers of one task
# Every cover must be reached in a step below the depth of the proof named
# with it, so that the proof sees the state.
$(foreach p,$(AGG_COVER_TASKS) $(AGG_DEEP_COVER_TASKS),$(BUILD)/agg_$(p).result): \
  $(BUILD)/agg_%.result: $(AGG_SOURCES)
	@mkdir -p $(BUILD)
	@echo "formal: starting agg_$*"
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/agg_$* aggpath.sby $* > $(BUILD)/agg_$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	log=$(BUILD)/agg_$*/logfile.txt; \
	status=$$(cut -d' ' -f1 $(BUILD)/agg_$*/status 2>/dev/null); \
	steps=""; missing=""; beyond=""; \
	for pair in $(AGG_COVERS_$*); do \
	  cover=$${pair%%:*}; proof=$${pair##*:}; \
	  limit=$$(sed -n 's/^'$$proof': depth //p' aggpath.sby); \
	  step=$$(sed -n 's/.*Reached cover statement in step \([0-9][0-9]*\) at .*[ .]f_'$$cover'$$/\1/p' $$log 2>/dev/null | head -n 1); \
	  if [ -z "$$step" ]; then missing="$$missing $$cover"; continue; fi; \
	  steps="$${steps:+$$steps,} $$cover $$step"; \
	  if [ -z "$$limit" ] || [ $$step -ge $$limit ]; then beyond="$$beyond $$cover"; fi; \
	done; \
	depth=$$(sed -n 's/^$*: depth //p' aggpath.sby); \
	detail="cover depth $$depth, $$seconds s, steps$${steps:- none}"; \
	if [ "$$status" = PASS ] && [ -z "$$missing" ] && [ -z "$$beyond" ]; then \
	  echo "PASS  agg_$*  $$detail" > $@; \
	else \
	  echo "FAIL  agg_$*  $$detail, status $${status:-none}, unreached$${missing:- none}, beyond the proof depth$${beyond:- none}, see build/formal/agg_$*" > $@; \
	fi; \
	echo "formal: finished agg_$* ($${status:-no status}, $$seconds s)"

# Run the merge and bond twins in Verilator
$(BUILD)/agg_twins.result: $(AGG_SOURCES) $(ROOT)/dv/formal_sim/tb_formal_agg.sv \
  $(ROOT)/dv/formal_sim/tb_formal_agg.f
	@mkdir -p $(AGG_SIM_DIR)
	@echo "formal: building the merge and bond twins"
	@start=$$(date +%s); \
	if ! (cd $(ROOT) && verilator $(SIM_FLAGS) --top-module tb_formal_agg \
	      -f dv/formal_sim/tb_formal_agg.f --Mdir build/formal/agg_sim/obj -o tb_formal_agg) \
	      > $(AGG_SIM_DIR)/build.log 2>&1; then \
	  echo "FAIL  agg_twins  Verilator build failed, see build/formal/agg_sim/build.log" > $@; \
	  exit 0; \
	fi; \
	failed=""; \
	for seed in $(SIM_SEEDS); do \
	  echo "formal: merge and bond twins seed $$seed"; \
	  if ! $(AGG_SIM_DIR)/obj/tb_formal_agg +seed=$$seed +cycles=$(SIM_CYCLES) \
	       > $(AGG_SIM_DIR)/seed_$$seed.log 2>&1 || \
	     ! grep -q "tb_formal_agg: PASS" $(AGG_SIM_DIR)/seed_$$seed.log; then \
	    failed="$$failed $$seed"; \
	  fi; \
	done; \
	seconds=$$(( $$(date +%s) - start )); \
	detail="verilator, $(words $(SIM_SEEDS)) seeds of $(SIM_CYCLES) cycles, $$seconds s"; \
	if [ -z "$$failed" ]; then \
	  echo "PASS  agg_twins  $$detail" > $@; \
	else \
	  echo "FAIL  agg_twins  $$detail, failing seeds$$failed, see build/formal/agg_sim" > $@; \
	fi

# Input stage proofs

AGG_IN_TASKS := prove bmc visible
AGG_IN_KNOWN :=
AGG_IN_SOURCES := agg_in.sby agg_in.f tgr_formal_agg_in.sv $(ROOT)/rtl/tgr_agg_pkg.sv \
  $(ROOT)/rtl/tgr_agg_in.sv
AGG_IN_COVERS := $(shell sed -n 's/^ *f_\([a-z_]*\) : cover.*/\1/p' tgr_formal_agg_in.sv)
AGG_IN_RESULTS := $(foreach t,$(AGG_IN_TASKS) covers $(AGG_IN_KNOWN),$(BUILD)/agg_in_$(t).result)
RESULTS += $(AGG_IN_RESULTS)

# Prove one input stage task
# A known failure must fail an assertion, and then counts as known. Any other
# end of it counts as a failure, and a pass as a pass.
$(foreach t,$(AGG_IN_TASKS) $(AGG_IN_KNOWN),$(BUILD)/agg_in_$(t).result): \
  $(BUILD)/agg_in_%.result: $(AGG_IN_SOURCES)
	@mkdir -p $(BUILD)
	@echo "formal: starting agg_in_$*"
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/agg_in_$* agg_in.sby $* > $(BUILD)/agg_in_$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	mode=$$(sed -n 's/^$*: mode //p' agg_in.sby); \
	depth=$$(sed -n 's/^$*: depth //p' agg_in.sby); \
	engine=$$(sed -n 's/^$*: \(smtbmc\|abc\|btor\) /\1 /p' agg_in.sby); \
	status=$$(cut -d' ' -f1 $(BUILD)/agg_in_$*/status 2>/dev/null); \
	where=$$(grep -m1 -o "Assert failed in .*\|failed assertion .*" $(BUILD)/agg_in_$*/logfile.txt 2>/dev/null); \
	detail="$$mode$${depth:+ depth $$depth}, $$engine, $$seconds s"; \
	if [ "$$status" = PASS ]; then \
	  echo "PASS  agg_in_$*  $$detail" > $@; \
	elif [ -n "$(filter $*,$(AGG_IN_KNOWN))" ] && [ "$$status" = FAIL ] && [ -n "$$where" ]; then \
	  echo "KNOWN  agg_in_$*  $$detail, known failure: $$where" > $@; \
	else \
	  echo "FAIL  agg_in_$*  $$detail, status $${status:-none} $$where, see build/formal/agg_in_$*" > $@; \
	fi; \
	echo "formal: finished agg_in_$* ($${status:-no status}, $$seconds s)"

# Search the input stage covers
# Every cover must be reached below the depth of the bounded task, so that
# the bounded check also sees the state.
$(BUILD)/agg_in_covers.result: $(AGG_IN_SOURCES)
	@mkdir -p $(BUILD)
	@echo "formal: starting agg_in_covers"
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/agg_in_covers agg_in.sby covers > $(BUILD)/agg_in_covers.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	log=$(BUILD)/agg_in_covers/logfile.txt; \
	status=$$(cut -d' ' -f1 $(BUILD)/agg_in_covers/status 2>/dev/null); \
	limit=$$(sed -n 's/^bmc: depth //p' agg_in.sby); \
	steps=""; missing=""; beyond=""; \
	for cover in $(AGG_IN_COVERS); do \
	  step=$$(sed -n 's/.*Reached cover statement in step \([0-9][0-9]*\) at .*[ .]f_'$$cover'$$/\1/p' $$log 2>/dev/null | head -n 1); \
	  if [ -z "$$step" ]; then missing="$$missing $$cover"; continue; fi; \
	  steps="$${steps:+$$steps,} $$cover $$step"; \
	  if [ -z "$$limit" ] || [ $$step -ge $$limit ]; then beyond="$$beyond $$cover"; fi; \
	done; \
	depth=$$(sed -n 's/^covers: depth //p' agg_in.sby); \
	detail="cover depth $$depth, $$seconds s, steps$${steps:- none}"; \
	if [ "$$status" = PASS ] && [ -n "$(strip $(AGG_IN_COVERS))" ] && [ -z "$$missing" ] && [ -z "$$beyond" ]; then \
	  echo "PASS  agg_in_covers  $$detail" > $@; \
	else \
	  echo "FAIL  agg_in_covers  $$detail, status $${status:-none}, unreached$${missing:- none}, beyond the bmc depth$${beyond:- none}, see build/formal/agg_in_covers" > $@; \
	fi; \
	echo "formal: finished agg_in_covers ($${status:-no status}, $$seconds s)"

# Bucket link error proof and its simulation twin

BUCKET_TASKS := error covers
BUCKET_SIM_DIR := $(BUILD)/bucket_sim
BUCKET_SOURCES := bucket.sby bucket.f tgr_formal_bucket.sv $(ROOT)/rtl/tgr_pkg.sv \
  $(ROOT)/rtl/tgr_bucket.sv $(ROOT)/rtl/tgr_bucket_group.sv $(ROOT)/rtl/prim/tgr_secded_enc.sv \
  $(ROOT)/rtl/prim/tgr_secded_dec.sv $(ROOT)/rtl/prim/tgr_ram_1r1w.sv
BUCKET_COVERS := $(shell sed -n 's/^ *f_\([a-z_]*\) : cover.*/\1/p' tgr_formal_bucket.sv)
BUCKET_RESULTS := $(foreach t,$(BUCKET_TASKS),$(BUILD)/bucket_$(t).result) \
  $(BUILD)/bucket_twins.result
RESULTS += $(BUCKET_RESULTS)

# Prove the bucket's handling of injected link errors
$(BUILD)/bucket_error.result: $(BUCKET_SOURCES)
	@mkdir -p $(BUILD)
	@echo "formal: starting bucket_error"
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/bucket_error bucket.sby error > $(BUILD)/bucket_error.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	depth=$$(sed -n 's/^error: depth //p' bucket.sby); \
	engine=$$(sed -n 's/^error: \(smtbmc\|abc\|btor\) /\1 /p' bucket.sby); \
	status=$$(cut -d' ' -f1 $(BUILD)/bucket_error/status 2>/dev/null); \
	detail="bmc depth $$depth, $$engine, $$seconds s"; \
	if [ "$$status" = PASS ]; then \
	  echo "PASS  bucket_error  $$detail" > $@; \
	else \
	  where=$$(grep -m1 -o "Assert failed in .*" $(BUILD)/bucket_error/logfile.txt 2>/dev/null); \
	  echo "FAIL  bucket_error  $$detail, status $${status:-none} $$where, see build/formal/bucket_error" > $@; \
	fi; \
	echo "formal: finished bucket_error ($${status:-no status}, $$seconds s)"

# Search the bucket covers
# Every cover must be reached below the depth of bucket_error, so that the
# proof also sees the state.
$(BUILD)/bucket_covers.result: $(BUCKET_SOURCES)
	@mkdir -p $(BUILD)
	@echo "formal: starting bucket_covers"
	@start=$$(date +%s); \
	sby -f -d $(BUILD)/bucket_covers bucket.sby covers > $(BUILD)/bucket_covers.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	log=$(BUILD)/bucket_covers/logfile.txt; \
	status=$$(cut -d' ' -f1 $(BUILD)/bucket_covers/status 2>/dev/null); \
	limit=$$(sed -n 's/^error: depth //p' bucket.sby); \
	steps=""; missing=""; beyond=""; \
	for cover in $(BUCKET_COVERS); do \
	  step=$$(sed -n 's/.*Reached cover statement in step \([0-9][0-9]*\) at .*[ .]f_'$$cover'$$/\1/p' $$log 2>/dev/null | head -n 1); \
	  if [ -z "$$step" ]; then missing="$$missing $$cover"; continue; fi; \
	  steps="$${steps:+$$steps,} $$cover $$step"; \
	  if [ -z "$$limit" ] || [ $$step -ge $$limit ]; then beyond="$$beyond $$cover"; fi; \
	done; \
	depth=$$(sed -n 's/^covers: depth //p' bucket.sby); \
	detail="cover depth $$depth, $$seconds s, steps$${steps:- none}"; \
	if [ "$$status" = PASS ] && [ -n "$(strip $(BUCKET_COVERS))" ] && [ -z "$$missing" ] && [ -z "$$beyond" ]; then \
	  echo "PASS  bucket_covers  $$detail" > $@; \
	else \
	  echo "FAIL  bucket_covers  $$detail, status $${status:-none}, unreached$${missing:- none}, beyond the bmc depth$${beyond:- none}, see build/formal/bucket_covers" > $@; \
	fi; \
	echo "formal: finished bucket_covers ($${status:-no status}, $$seconds s)"

# Run the bucket twins in Verilator
$(BUILD)/bucket_twins.result: $(BUCKET_SOURCES) $(ROOT)/dv/formal_sim/tb_formal_bucket.sv \
  $(ROOT)/dv/formal_sim/tb_formal_bucket.f
	@mkdir -p $(BUCKET_SIM_DIR)
	@echo "formal: building the bucket twins"
	@start=$$(date +%s); \
	if ! (cd $(ROOT) && verilator $(SIM_FLAGS) --top-module tb_formal_bucket \
	      -f dv/formal_sim/tb_formal_bucket.f --Mdir build/formal/bucket_sim/obj -o tb_formal_bucket) \
	      > $(BUCKET_SIM_DIR)/build.log 2>&1; then \
	  echo "FAIL  bucket_twins  Verilator build failed, see build/formal/bucket_sim/build.log" > $@; \
	  exit 0; \
	fi; \
	failed=""; \
	for seed in $(SIM_SEEDS); do \
	  echo "formal: bucket twins seed $$seed"; \
	  if ! $(BUCKET_SIM_DIR)/obj/tb_formal_bucket +seed=$$seed +cycles=$(SIM_CYCLES) \
	       > $(BUCKET_SIM_DIR)/seed_$$seed.log 2>&1 || \
	     ! grep -q "tb_formal_bucket: PASS" $(BUCKET_SIM_DIR)/seed_$$seed.log; then \
	    failed="$$failed $$seed"; \
	  fi; \
	done; \
	seconds=$$(( $$(date +%s) - start )); \
	detail="verilator, $(words $(SIM_SEEDS)) seeds of $(SIM_CYCLES) cycles, $$seconds s"; \
	if [ -z "$$failed" ]; then \
	  echo "PASS  bucket_twins  $$detail" > $@; \
	else \
	  echo "FAIL  bucket_twins  $$detail, failing seeds$$failed, see build/formal/bucket_sim" > $@; \
	fi
