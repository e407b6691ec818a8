# Maulstick-TOE build and test entry points
BUILD     ?= build
VERILATOR ?= verilator
YOSYS     ?= yosys
SLANG     ?= slang
JOBS      ?= $(shell nproc)
PAR       ?= 2
SEED      ?= 1
COVERAGE  ?= 0
PYTHON    ?= python3
export TMPDIR := /tmp

RTL_F     := rtl/mtoe_top.f
MACRO_F   := dv/macros/macros.f
UNITS     := $(notdir $(wildcard dv/unit/*))
UNIT_COVER := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user -MAKEFLAGS OPT_SLOW=-O0)

# Lint waivers, each with its reason:
#  DECLFILENAME: the macro models keep the PDK's module names.
LINT_WAIVE := -Wno-DECLFILENAME

.PHONY: all lint test coverage elab formal formal-long model reset-x mutants synth pnr \
        $(addprefix unit-,$(UNITS)) $(addprefix unit-build-,$(UNITS))

all: lint test elab

# Verilator -Wall and slang on each shipped build: behavioural RAMs, and
# the macro-mapped build with the project's macro models
lint:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module mtoe_top -f $(RTL_F)
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -Irtl -DMTOE_USE_MACROS --top-module mtoe_top -f $(RTL_F) -f $(MACRO_F)
	$(SLANG) -q -Irtl --top mtoe_top -f $(RTL_F)
	$(SLANG) -q -Irtl -DMTOE_USE_MACROS --top mtoe_top -f $(RTL_F) -f $(MACRO_F)

# Yosys reads the whole design and finds no latch, loop, undriven or
# multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# Every unit and top-level test in dv/tests/tests.txt, PAR at a time
test:
	$(MAKE) -C dv/tb model-check BUILD=$(abspath $(BUILD))/verif
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD) --par $(PAR) --jobs $(JOBS)

# Line and branch coverage of rtl/ and the cover points, from every test
# in the list built with coverage
coverage:
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD)/cov --par $(PAR) --jobs $(JOBS) --coverage
	$(PYTHON) dv/coverage/report.py --build $(BUILD)/cov --rtl rtl \
	  --exclude dv/coverage/exclusions.txt --known doc/known_issues.rst

# Unit testbenches: dv/unit/NAME/tb.sv (module tb) with dv/unit/NAME/files.f
$(addprefix unit-build-,$(UNITS)): unit-build-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal -Irtl -DMTOE_USE_MACROS $(UNIT_COVER) \
	  --top-module tb -Mdir $(BUILD)/unit/$* -o tb -f dv/unit/$*/files.f dv/unit/$*/tb.sv \
	  > $(BUILD)/unit/$*/build.log 2>&1 || (tail -30 $(BUILD)/unit/$*/build.log; exit 1)

$(addprefix unit-,$(UNITS)): unit-%: unit-build-%
	cd $(BUILD)/unit/$* && ./tb +verilator+seed+$(SEED) > run.log 2>&1; rc=$$?; tail -5 run.log; \
	  grep -q '^PASS' run.log && [ $$rc -eq 0 ]

# SymbiYosys proofs at small sizes, one line per proof
formal:
	dv/scripts/run_formal.sh $(BUILD)

# Deeper proofs, too slow for CI
formal-long:
	FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-7200} PAR=$${PAR:-2} dv/scripts/run_formal.sh $(BUILD) dv/formal/long

# Every control output known after reset from X, on the RTL in Icarus
reset-x:
	@mkdir -p $(BUILD)/reset_x
	iverilog -g2005 -Irtl -DMTOE_USE_MACROS -s reset_x_tb -o $(BUILD)/reset_x/reset_x.vvp \
	  dv/gate/reset_x_tb.v $$(cat $(RTL_F)) $$(cat $(MACRO_F))
	vvp -n $(BUILD)/reset_x/reset_x.vvp | tee $(BUILD)/reset_x/run.log | tail -n 3
	grep -q '^PASS' $(BUILD)/reset_x/run.log

# Planted faults of dv/mutants/mutants.tsv, each in its own copy of the tree
mutants:
	$(PYTHON) dv/mutants/run.py --build $(abspath $(BUILD))/mutants --parallel $(PAR) --jobs $(JOBS)

model:
	model/run.sh

include syn/synth.mk
