# Tangara-ROC build targets

TOP ?= tgr_top
RTL_F ?= rtl/tgr_top.f
ASAP7_F ?= rtl/tgr_top_asap7.f
QUAD_TOP := tgr_quad
QUAD_F ?= rtl/tgr_quad.f
QUAD_ASAP7_F ?= rtl/tgr_quad_asap7.f
MACRO_MODELS := syn/models/fakeram_256x64.v syn/models/fakeregfile_128x64.v
BUILD := build

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP)
SLANG := slang --top $(TOP)

.PHONY: lint elab test regress regress-quad model synth pnr coverage formal formal-deep mutants clean

# Lint both shipped builds
lint:
	@mkdir -p $(BUILD)/lint
	@echo "lint: verilator on $(RTL_F)"
	$(VERILATOR_LINT) -f $(RTL_F)
	@echo "lint: verilator on $(ASAP7_F) with macro models"
	$(VERILATOR_LINT) -f $(ASAP7_F) $(MACRO_MODELS)
	@echo "lint: slang on $(RTL_F)"
	$(SLANG) -f $(RTL_F)
	@echo "lint: slang on $(ASAP7_F) with macro models"
	$(SLANG) -f $(ASAP7_F) $(MACRO_MODELS)
	@echo "lint: verilator on $(QUAD_F)"
	verilator --lint-only -Wall --top-module $(QUAD_TOP) -f $(QUAD_F)
	@echo "lint: verilator on $(QUAD_ASAP7_F) with macro models"
	verilator --lint-only -Wall --top-module $(QUAD_TOP) -f $(QUAD_ASAP7_F) $(MACRO_MODELS)
	@echo "lint: slang on $(QUAD_F)"
	slang --top $(QUAD_TOP) -f $(QUAD_F)
	@echo "lint: slang on $(QUAD_ASAP7_F) with macro models"
	slang --top $(QUAD_TOP) -f $(QUAD_ASAP7_F) $(MACRO_MODELS)
	@echo "lint: passed"

# Elaborate in Yosys, then reject latches, loops and bad drivers
ELAB_SCRIPT := read_slang -f $(RTL_F) --top $(TOP); hierarchy -top $(TOP); proc; flatten; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; check -assert
QUAD_ELAB_SCRIPT := read_slang -f $(QUAD_F) --top $(QUAD_TOP); hierarchy -top $(QUAD_TOP); proc; \
  flatten; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; check -assert

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys on $(RTL_F), log in $(BUILD)/elab/elab.log"
	yosys -q -l $(BUILD)/elab/elab.log -p '$(ELAB_SCRIPT)'
	@echo "elab: yosys on $(QUAD_F), log in $(BUILD)/elab/elab_quad.log"
	yosys -q -l $(BUILD)/elab/elab_quad.log -p '$(QUAD_ELAB_SCRIPT)'
	@echo "elab: passed"

test:
	python3 dv/run_tests.py

# Run the mixed random test on SEEDS seeds from FIRST_SEED on
SEEDS ?= 10
FIRST_SEED ?= 1
REGRESS_JOBS ?= 3

regress:
	python3 dv/run_tests.py -j $(REGRESS_JOBS) --seeds $(SEEDS) --first-seed $(FIRST_SEED) mixed

# Run the quad_mixed random test of tgr_quad in the same way
regress-quad:
	python3 dv/run_tests.py -j $(REGRESS_JOBS) --seeds $(SEEDS) --first-seed $(FIRST_SEED) quad_mixed

model:
	@test -f dv/model/run.sh || { echo "model: dv/model/run.sh is missing"; exit 1; }
	bash dv/model/run.sh

synth pnr:
	@test -f syn/Makefile || { echo "$@: syn/Makefile is missing"; exit 1; }
	$(MAKE) -C syn $@

coverage:
	@test -f dv/coverage.sh || { echo "coverage: dv/coverage.sh is missing"; exit 1; }
	bash dv/coverage.sh

formal:
	@test -f formal/Makefile || { echo "formal: formal/Makefile is missing"; exit 1; }
	$(MAKE) -C formal

formal-deep:
	@test -f formal/Makefile || { echo "formal: formal/Makefile is missing"; exit 1; }
	$(MAKE) -C formal deep

mutants:
	@test -f dv/mutants/run.sh || { echo "mutants: dv/mutants/run.sh is missing"; exit 1; }
	bash dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
