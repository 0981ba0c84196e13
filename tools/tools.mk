# Commands of the team's simulator, synthesis, synthesis lint, router and equivalence checker.
# The root Makefile includes this file, and nothing outside tools/ names these programs.

TOOLS_DIR ?= tools
BUILD_DIR ?= build

# Programs that CI needs and that no package registry carries
CI_TOOLS := poppy gatesyn

# Simulator hook for dv/run_tests.py
export TBS_SIM_DRIVER := $(abspath $(TOOLS_DIR)/sim/driver.py)

# Synthesis lint (make elab): refuses latches, combinational loops, undriven and multiply
# driven nets. The macro model is trusted and stands in for the macro's ports.
ELAB_LINT = gatesyn lint --rules chip --no-latches --ours $(MACRO_MODEL)

# Synthesis (make synth, and each unit of make pnr)
# synth_run TOP[,KEPT MODULES[,KEEP REGISTERS]]: netlist, stages, register record, log and
# summary in $(BUILD_DIR)/synth/TOP. Kept modules stay as hierarchy, and with KEEP REGISTERS
# at 1 equal and constant registers stay apart.
SYNTH_THREADS ?= 4
SYNTH_SCRIPT := $(TOOLS_DIR)/synth/synth.tcl
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_LIBS = $(ASAP7_SLOW_LIBS) $(MACRO_LIBS)

define synth_run
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(BUILD_DIR)/synth/$(1) && mkdir -p $(BUILD_DIR)/synth/$(1)
	@echo "synth: $(1)"
	@TBS_TOP=$(1) TBS_FILELIST=$(abspath $(RTL_LIST)) TBS_SDC=$(abspath $(SDC)) \
	  TBS_LIBS="$(SYNTH_LIBS)" TBS_OUT=$(abspath $(BUILD_DIR)/synth/$(1)) TBS_THREADS=$(SYNTH_THREADS) \
	  TBS_KEEP_MODULES="$(2)" TBS_KEEP_REGISTERS=$(if $(3),1,0) gatesyn $(SYNTH_SCRIPT) > $(BUILD_DIR)/synth/$(1)/synth.log 2>&1 \
	  || { tail -30 $(BUILD_DIR)/synth/$(1)/synth.log; echo "synth: $(1) failed"; exit 1; }
	@$(PYTHON) $(TOOLS_DIR)/synth/summary.py $(BUILD_DIR)/synth/$(1) $(1)
endef

# Layout and equivalence (make pnr)
# layout_run DESIGN: synthesis, the stock flow on the router and the sign-off checks
# The flow runs in a make of its own, serial and without -k, because its stages write side
# files (the .sdc of each stage) that a parallel make does not wait for.
ROUTER_EXE ?= $(shell command -v laypnr)
PNR_CORES ?= 3

define layout_run
	$(call synth_run,$(1),$(EQUIV_PARTS_$(1)),$(filter $(1),$(EQUIV_SEPARATE_REGISTERS)))
	@test -n "$(ROUTER_EXE)" || { echo "pnr: the router is not on PATH"; exit 1; }
	@rm -rf $(BUILD_DIR)/pnr/$(1) && mkdir -p $(BUILD_DIR)/pnr/$(1)
	@echo "pnr: $(1)"
	@MAKEFLAGS= make -j1 --no-print-directory -C $(BUILD_DIR)/pnr/$(1) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(1) \
	  WORK_HOME=$(abspath $(BUILD_DIR)/pnr/$(1)) OPENROAD_EXE=$(ROUTER_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $(BUILD_DIR)/synth/$(1)/$(1).v) NUM_CORES=$(PNR_CORES) \
	  > $(BUILD_DIR)/pnr/$(1)/flow.log 2>&1 \
	  || { tail -30 $(BUILD_DIR)/pnr/$(1)/flow.log; echo "pnr: the flow stopped on $(1)"; exit 1; }
	@$(PYTHON) $(TOOLS_DIR)/flow/check_layout.py $(BUILD_DIR)/pnr/$(1) $(1)
endef

# equiv_run DESIGN: the routed netlist of layout_run against the RTL
# The compressor, post-correlator, first-path estimator, readout and keystream generator are
# proven part by part: each part of EQUIV_PARTS_<unit> against its RTL, the unit's top with
# those parts as boxes, and the routed netlist against the synthesized one with registers paired.
# EQUIV_BUDGET is the wall limit of each checker run and EQUIV_RUN_BUDGET that of the whole unit,
# both in seconds.
EQUIV_PARTS_tbs_compressor := tbs_compressor_front tbs_compressor_stats tbs_compressor_round \
  tbs_compressor_packer
EQUIV_PARTS_tbs_postcorr := tbs_postcorr_sequencer tbs_postcorr_codeload tbs_postcorr_lane_array \
  tbs_postcorr_dc tbs_postcorr_holding
# The estimator's multiplier array is proven with its issue stage, lanes, path removal and
# amplitude scaling as boxes, and each of those alone.
EQUIV_PARTS_tbs_firstpath := tbs_firstpath_intake tbs_firstpath_snapshot tbs_firstpath_context \
  tbs_firstpath_array tbs_firstpath_array_issue tbs_firstpath_array_removal \
  tbs_firstpath_array_scale tbs_firstpath_array_lane tbs_firstpath_scan

# The readout's top holds the payload FIFO and the register-file wrappers beside its parts.
EQUIV_PARTS_tbs_readout := tbs_readout_intake tbs_readout_tracker tbs_readout_writer

# The keystream generator's AES engine is kept apart, because the flat unit gave no answer.
EQUIV_PARTS_tbs_keystream := tbs_keystream_aes

# Units whose registers all stay apart in synthesis, one to one with the RTL's
EQUIV_SEPARATE_REGISTERS := tbs_compressor tbs_postcorr tbs_readout
EQUIV_BUDGET ?= 1800
EQUIV_RUN_BUDGET ?= 5400
EQUIV_THREADS ?= 3
EQUIV_ROUTED = $(BUILD_DIR)/pnr/$(1)/results/asap7/$(1)/base/6_final.v

define equiv_run
	@test -f $(EQUIV_ROUTED) || { echo "equivalence: no routed netlist of $(1)"; exit 1; }
	$(if $(EQUIV_PARTS_$(1)),@$(PYTHON) $(TOOLS_DIR)/equiv/prove_parts.py --top $(1) \
	  --netlist $(BUILD_DIR)/synth/$(1)/$(1).v --routed $(EQUIV_ROUTED) \
	  --parts "$(EQUIV_PARTS_$(1))" --filelist $(abspath $(RTL_LIST)) --libs "$(SYNTH_LIBS)" \
	  --work $(BUILD_DIR)/equiv/$(1) --budget $(EQUIV_BUDGET) --run-budget $(EQUIV_RUN_BUDGET) \
	  --threads $(EQUIV_THREADS),@$(TOOLS_DIR)/equiv/run_equiv.sh $(1) $(EQUIV_ROUTED) \
	  $(BUILD_DIR)/synth/$(1)/stages $(BUILD_DIR)/equiv/$(1) $(abspath $(RTL_LIST)) "$(SYNTH_LIBS)")
endef

# Gate-level tests (make gate): the synthesized whole block under the cocotb entries of
# dv/tests/gate, with the kit's cell models and the project's macro model
ASAP7_CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) \
  $(ASAP7_CELL_MODEL_DIR)/empty.v
# One at a time: the whole block takes about 18 GB in the simulator
GATE_JOBS ?= 1

define gate_run
	@test -f $(BUILD_DIR)/synth/$(1)/$(1).v || { echo "gate: no netlist of $(1), run make synth"; exit 1; }
	@mkdir -p $(BUILD_DIR)/gate
	@printf '%s\n' $(abspath $(ASAP7_CELL_MODELS)) $(abspath $(MACRO_MODEL)) \
	  $(abspath $(BUILD_DIR)/synth/$(1)/$(1).v) > $(BUILD_DIR)/gate/$(1).f
	TBS_SIM_DRIVER=$(abspath $(TOOLS_DIR)/sim/gate_driver.py) \
	  TBS_GATE_FILELIST=$(abspath $(BUILD_DIR)/gate/$(1).f) \
	  $(PYTHON) dv/run_tests.py --suites-dir dv/tests/gate --build-dir $(BUILD_DIR)/gate -j $(GATE_JOBS)
endef
