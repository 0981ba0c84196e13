# Tabernas-UWB build and verification targets. CI runs: make lint test elab coverage formal mutants

TOP := tbs_top
RTL_LIST := rtl/tbs_rtl.f
SIM_LIST := rtl/tbs_sim.f
MACRO_MODEL := rtl/macros/fakeregfile_128x64.sv
SDC := syn/constraints.sdc
PYTHON ?= python3
JOBS ?= $(shell nproc)

include tools/tools.mk

# Wrapper builds checked on their own, at the sizes the units use
COMMON_LIST := rtl/units/common.f
COMMON_CHECKERS := rtl/checkers/common.f
COMMON_CONFIGS := \
  tbs_ram_1r1w:-GWIDTH=16,-GDEPTH=40 \
  tbs_ram_1r1w:-GWIDTH=52,-GDEPTH=512 \
  tbs_ram_1r1w:-GWIDTH=100,-GDEPTH=200 \
  tbs_fifo:-GWIDTH=128,-GDEPTH=64 \
  tbs_fifo:-GWIDTH=8,-GDEPTH=6 \
  tbs_fifo:-GWIDTH=66,-GDEPTH=8,-GSLICES=4 \
  tbs_sync:-GWIDTH=4 \
  tbs_reset_sync:

VERILATOR_LINT := verilator --lint-only -Wall --quiet
SLANG_LINT := slang -Werror --quiet

.PHONY: check-tools help pnr-% layout-% equiv-% lint lint-common lint-rtl lint-sim test test-long elab elab-common elab-top mutants formal \
  coverage synth synth-% pnr gate study compare-ports

help:
	@echo "make lint      Verilator -Wall and slang on the synthesizable and simulation builds"
	@echo "make test      the model's tests and all test suites but the long entries"
	@echo "make test-long every entry, the long ones included"
	@echo "make elab      synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make mutants   mutation runs of the units in dv/mutants/ci_units.txt"
	@echo "make formal    every proof in dv/formal/*.sby"
	@echo "make coverage  line and branch coverage under Verilator (build/coverage)"
	@echo "make synth     full-size synthesis of tbs_top at the slow corner (build/synth)"
	@echo "make synth-U   synthesis of unit U alone, such as synth-tbs_derotator"
	@echo "make pnr       after make synth: layout and equivalence of every unit, the gate-level"
	@echo "               tests, then a table of results (build/pnr, build/equiv, build/gate)"
	@echo "make pnr-U     layout and equivalence of unit U alone, such as pnr-tbs_ingress"
	@echo "make layout-U  layout and checks of unit U alone; make equiv-U its equivalence"
	@echo "make gate      gate-level tests of the synthesized block (run make synth first)"
	@echo "make study     first-path, Farrow, acquisition, tracking and lock studies"
	@echo "make compare-ports OLD=REF [NEW=REF]  port traces of two RTL trees, cycle by cycle"
	@echo "CI runs: make lint test elab coverage formal mutants"

check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not installed"; exit 1; }; \
	done

# Lint
lint: lint-common lint-rtl lint-sim

lint-common:
	@set -e; for config in $(COMMON_CONFIGS); do \
	  top=$${config%%:*}; params=$$(echo $${config#*:} | tr ',' ' '); \
	  $(VERILATOR_LINT) --top-module $$top $$params rtl/lint/rtl.vlt -F $(COMMON_LIST) \
	    -v $(MACRO_MODEL); \
	  $(VERILATOR_LINT) --top-module $$top $$params rtl/lint/sim.vlt -F $(COMMON_LIST) \
	    $(MACRO_MODEL) -F rtl/checkers/arm.f -F $(COMMON_CHECKERS); \
	  $(SLANG_LINT) --top $$top $$params -F $(COMMON_LIST) -v $(MACRO_MODEL); \
	  $(SLANG_LINT) --top $$top $$params -F $(COMMON_LIST) $(MACRO_MODEL) -F rtl/checkers/arm.f -F $(COMMON_CHECKERS); \
	  echo "lint: $$top $$params clean"; \
	done

lint-rtl:
	$(VERILATOR_LINT) --top-module $(TOP) rtl/lint/rtl.vlt -F $(RTL_LIST) -v $(MACRO_MODEL)
	$(SLANG_LINT) --top $(TOP) -F $(RTL_LIST) -v $(MACRO_MODEL)
	@echo "lint: $(TOP) synthesizable build clean"

lint-sim:
	$(VERILATOR_LINT) --top-module $(TOP) rtl/lint/sim.vlt -F $(SIM_LIST)
	$(SLANG_LINT) --top $(TOP) -F $(SIM_LIST)
	@echo "lint: $(TOP) simulation build clean"

# Tests
test:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests dv/top/environment_check.py
	$(PYTHON) dv/run_tests.py -j $(JOBS)

# The entries marked long in the suites, which CI leaves out for time
test-long:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --long

# Port traces of the entries in dv/tests/port_compare.yaml, run on rtl/ of the git commits OLD
# and NEW (this tree's rtl/ when NEW is not given) and compared cycle by cycle. Not part of CI.
OLD ?= main
COMPARE_JOBS ?= 3
compare-ports:
	$(PYTHON) dv/compare_ports.py --old $(OLD) $(if $(NEW),--new $(NEW)) -j $(COMPARE_JOBS) \
	  --build-dir $(BUILD_DIR)/compare_ports

# Synthesis lint
elab: elab-common elab-top

elab-common:
	@mkdir -p build/elab
	@set -e; for config in $(COMMON_CONFIGS); do \
	  top=$${config%%:*}; params=$$(echo $${config#*:} | tr ',' ' '); \
	  log=build/elab/$$top$$(echo $$params | tr -d ' =-').log; \
	  $(ELAB_LINT) --top $$top $$params -F $(COMMON_LIST) > $$log 2>&1 \
	    || { grep -v '^generated-by' $$log; echo "elab: $$top $$params refused"; exit 1; }; \
	  echo "elab: $$top $$params clean"; \
	done

elab-top:
	@mkdir -p build/elab
	@$(ELAB_LINT) --top $(TOP) -F $(RTL_LIST) > build/elab/$(TOP).log 2>&1 \
	  || { grep -v '^generated-by' build/elab/$(TOP).log; echo "elab: $(TOP) refused"; exit 1; }
	@echo "elab: $(TOP) clean"

# Mutation testing
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --ci -j $(JOBS)

# Formal proofs, three at a time
FORMAL_JOBS ?= 3

formal:
	$(PYTHON) dv/formal/run_formal.py -j $(FORMAL_JOBS)

# Coverage (Verilator)
# Entry folders are cleared so that no coverage file of an earlier run is merged. Models in
# build/verilator/builds are kept, and Verilator and make rebuild only what changed.
COVERAGE_DIR := build/verilator
coverage:
	@mkdir -p $(COVERAGE_DIR)
	@find $(COVERAGE_DIR) -mindepth 1 -maxdepth 1 ! -name builds -exec rm -rf {} +
	$(PYTHON) dv/sim/run_coverage.py -j $(JOBS) $(COVERAGE_DIR) build/coverage

# Implementation
# The whole design is far over 40,000 cells, so the layout runs unit by unit (syn/config.mk)
PNR_DESIGNS ?= tbs_ingress tbs_control tbs_codegen tbs_compressor tbs_derotator tbs_tracking \
  tbs_accumulator tbs_readout tbs_acquisition tbs_resampler tbs_postcorr tbs_firstpath \
  tbs_keystream tbs_livecorr

# Every unit that the top instantiates must be laid out. The reset synchronizer is a wrapper.
UNIT_INSTANCE := s/^ *tbs_([a-z0-9_]+) u_\1 \($$/tbs_\1/p
TOP_UNITS := $(filter-out tbs_reset_sync,$(shell sed -n -E '$(UNIT_INSTANCE)' rtl/$(TOP).sv))
PNR_MISSING := $(filter-out $(PNR_DESIGNS),$(TOP_UNITS))

# Result files of make pnr. A unit's equivalence result is written only when its proof passed.
EQUIV_RESULT = $(BUILD_DIR)/equiv/$(1)/result.txt
GATE_RESULT := $(BUILD_DIR)/gate/result.txt
PARTS_UNITS = $(foreach unit,$(PNR_DESIGNS),$(if $(EQUIV_PARTS_$(unit)),$(unit)))
EQUIV_STEPS = import json, sys; steps = json.load(open(sys.argv[1])); \
  print(sum(step["exit"] == 0 for step in steps), "of", len(steps), "steps")

synth:
	$(call synth_run,$(TOP))

# One unit alone, such as make synth-tbs_derotator
synth-%:
	$(call synth_run,$*)

# Every unit, each to the end even where another fails, then the gate-level tests and the table.
# Units run in parallel under make -jN.
pnr:
	$(if $(TOP_UNITS),,$(error pnr: no unit instance found in rtl/$(TOP).sv))
	$(if $(PNR_MISSING),$(error pnr: PNR_DESIGNS lacks $(PNR_MISSING), which $(TOP) instantiates))
	@rm -f $(GATE_RESULT)
	@$(MAKE) -k --no-print-directory $(addprefix pnr-,$(PNR_DESIGNS)) \
	  || echo "pnr: at least one unit failed"
	@$(MAKE) --no-print-directory gate || echo "pnr: the gate-level tests failed"
	@$(pnr_table)

# Table of make pnr: a unit passes with a passing layout check and a proven equivalence
define pnr_table
failed=0; \
echo; \
printf '%-18s%-12s%10s%10s  %-32s%s\n' unit layout "setup WC" "hold BC" equivalence result; \
for unit in $(PNR_DESIGNS); do \
  summary=$(BUILD_DIR)/pnr/$$unit/layout_summary.txt; \
  equiv=$(BUILD_DIR)/equiv/$$unit; \
  layout="no summary"; setup=-; hold=-; \
  if [ -f $$summary ]; then \
    field() { \
      awk -v key=$$1 '{for (i = 1; i < NF; i++) if ($$i == key) print $$(i + 1)}' $$summary; }; \
    layout=$$(field result); setup=$$(field setup_wns_wc_ps); hold=$$(field hold_wns_bc_ps); \
  fi; \
  proof="not run"; \
  if [ -f $$equiv/result.txt ]; then proof=proven; \
  elif [ -d $$equiv ]; then proof="not proven"; fi; \
  case "$$proof: $(PARTS_UNITS) " in "not run:"*) ;; \
    *" $$unit "*) [ -f $$equiv/summary.json ] || proof="not proven, no summary";; esac; \
  if [ -f $$equiv/summary.json ]; then \
    steps=$$($(PYTHON) -c '$(EQUIV_STEPS)' $$equiv/summary.json 2> /dev/null) \
      || steps="unreadable summary"; \
    proof="$$proof, $$steps"; \
    case "$$steps" in "0 of 0 steps"|unreadable*) proof="not proven, $$steps";; \
      *) set -- $$steps; [ "$$1" = "$$3" ] || proof="not proven, $$steps";; esac; \
  fi; \
  result=fail; \
  if [ "$$layout" = pass ] && [ "$${proof%%,*}" = proven ]; then result=pass; else failed=1; fi; \
  printf '%-18s%-12s%10s%10s  %-32s%s\n' $$unit "$$layout" "$$setup" "$$hold" "$$proof" $$result; \
done; \
gate="failed"; \
if [ -f $(GATE_RESULT) ]; then gate=passed; \
elif [ ! -f $(BUILD_DIR)/synth/$(TOP)/$(TOP).v ]; then \
  gate="not run, no netlist of make synth"; fi; \
[ "$$gate" = passed ] || failed=1; \
echo "gate-level tests  $$gate"; \
if [ $$failed = 0 ]; then echo "pnr: every unit and the gate-level tests pass"; \
else echo "pnr: FAIL"; exit 1; fi
endef

# Gate-level tests of the netlist that make synth wrote
gate:
	@rm -f $(GATE_RESULT)
	$(call gate_run,$(TOP))
	@echo pass > $(GATE_RESULT)

# One unit: layout and checks, then equivalence. Each half also runs alone.
pnr-%:
	@rm -rf $(BUILD_DIR)/pnr/$*/layout_summary.txt $(BUILD_DIR)/equiv/$*
	$(call layout_run,$*)
	$(call equiv_run,$*)
	@echo pass > $(call EQUIV_RESULT,$*)

layout-%:
	$(call layout_run,$*)

equiv-%:
	@rm -f $(call EQUIV_RESULT,$*) $(BUILD_DIR)/equiv/$*/summary.txt $(BUILD_DIR)/equiv/$*/summary.json
	$(call equiv_run,$*)
	@echo pass > $(call EQUIV_RESULT,$*)

study:
	$(PYTHON) dv/study/firstpath_study.py
	$(PYTHON) dv/study/farrow_error.py
	$(PYTHON) dv/study/acquisition_study.py
	$(PYTHON) dv/study/tracking_study.py
	$(PYTHON) dv/study/lock_study.py
