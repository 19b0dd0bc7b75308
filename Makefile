# ============================================================================
# Makefile : lint, test, elaboration and models
# ============================================================================
include tools/tools.mk

BUILD      ?= build
RTL_FULL   := rtl/lv_vdec_full.f
RTL_EDGE   := rtl/lv_vdec_edge.f
TESTS      ?=

export BUILD

.PHONY: all lint test elab model mutants formal formal-long clean format synth synth-edge synth-units synth-ram pnr

FORMAT     := verible-verilog-format --indentation_spaces=4 --column_limit=100 --inplace

all: lint test elab

# ----------------------------------------------------------------------------
# Lint of both shipped builds
# ----------------------------------------------------------------------------
# The parts are independent, so make -j runs them side by side. While both
# builds read one file list, slang elaborates it once with both tops.
.PHONY: lint-full lint-edge lint-slang lint-regs elab-full elab-edge

lint: lint-full lint-edge lint-slang lint-regs

lint-full:
	$(VERILATOR) --lint-only -Wall -F $(RTL_FULL) --top-module lv_vdec_full

lint-edge:
	$(VERILATOR) --lint-only -Wall -F $(RTL_EDGE) --top-module lv_vdec_edge

lint-slang:
	if cmp -s $(RTL_FULL) $(RTL_EDGE); then \
	    $(SLANG) -q -F $(RTL_FULL) --top lv_vdec_full --top lv_vdec_edge; \
	else \
	    $(SLANG) -q -F $(RTL_FULL) --top lv_vdec_full && \
	    $(SLANG) -q -F $(RTL_EDGE) --top lv_vdec_edge; \
	fi

lint-regs:
	python3 sw/gen_regs.py --check

# ----------------------------------------------------------------------------
# Elaboration: no unintended latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab: elab-full elab-edge

elab-full:
	$(ELAB_LINT) --top lv_vdec_full -F $(RTL_FULL)

elab-edge:
	$(ELAB_LINT) --top lv_vdec_edge -F $(RTL_EDGE)

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------
MODELS     := lv_fp lv_l2pipe lv_l1fill lv_byid

model: $(addprefix model-,$(MODELS))

model-%:
	mkdir -p $(BUILD)/model
	rumur --deadlock-detection stuck dv/murphi/$*.m --output $(BUILD)/model/$*.c
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout 300 $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1; \
	    rc=$$?; tail -4 $(BUILD)/model/$*.log; \
	    grep -q "No error found" $(BUILD)/model/$*.log && [ $$rc -eq 0 ]

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# The model's unit tests run beside the testbenches, and both logs are
# printed when both have ended.
test:
	mkdir -p $(BUILD)
	(cd dv/model && python3 -m unittest) > $(BUILD)/model-tests.log 2>&1 & unit=$$!; \
	    bash dv/run_tests.sh $(TESTS) > $(BUILD)/tests.log 2>&1; benches=$$?; \
	    wait $$unit; model=$$?; \
	    cat $(BUILD)/model-tests.log $(BUILD)/tests.log; \
	    [ $$model -eq 0 ] && [ $$benches -eq 0 ]

test-%:
	bash dv/run_tests.sh $*

# ----------------------------------------------------------------------------
# Corruption campaign on the seeds of dv/campaign/seeds.txt (outside CI, hours)
# ----------------------------------------------------------------------------
.PHONY: campaign

campaign:
	python3 dv/campaign/run_campaign.py

# ----------------------------------------------------------------------------
# Line and branch coverage of the RTL under Verilator
# ----------------------------------------------------------------------------
.PHONY: coverage

coverage:
	VERILATOR=$(VERILATOR) bash dv/coverage/run_coverage.sh $(COV_TESTS)

# ----------------------------------------------------------------------------
# Formal proofs of dv/formal/proofs, and of proofs_long outside CI, by id with PROOFS
# ----------------------------------------------------------------------------
PROOFS     ?=

formal:
	bash dv/formal/run_proofs.sh $(PROOFS)

formal-long:
	FORMAL_LIST=proofs_long bash dv/formal/run_proofs.sh $(PROOFS)

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy against its test
# ----------------------------------------------------------------------------
MUTANTS    ?=

mutants:
	python3 dv/mutants/mutants.py run $(MUTANTS)

# ----------------------------------------------------------------------------
# Performance streams with stage probes (outside CI, several minutes)
# ----------------------------------------------------------------------------
.PHONY: perf

perf:
	bash dv/perf/run_perf.sh
	bash dv/perf/run_bandwidth.sh

# ----------------------------------------------------------------------------
# Synthesis at the slow corner (outside CI)
# ----------------------------------------------------------------------------
SDC         := syn/lv_vdec.sdc
SYNTH_UNITS := lv_ed lv_engine lv_sched lv_regs lv_axi_fabric lv_cabac lv_cavlc \
               lv_inter lv_intra lv_iqit lv_deblock lv_ref_fetch lv_mvd lv_rec_rd \
               lv_writeback lv_l2 lv_l2_bank lv_rc_decomp

# Edge-build parameters of each unit, for the edge unit runs and make pnr.
# The units not named here have no parameter that the builds set.
EDGE_SIZE   := MAX_WIDTH_MBS=120 MAX_HEIGHT_MBS=68
EDGE_CORE   := NUM_ED=1 NUM_RE=1 NUM_CTX=16 HAS_L2=0 $(EDGE_SIZE)
EDGE_UNITS  := $(filter-out lv_l2 lv_l2_bank lv_rc_decomp,$(SYNTH_UNITS))
EDGE_PARAMS_lv_ed         := $(EDGE_SIZE)
EDGE_PARAMS_lv_engine     := $(EDGE_SIZE) HAS_RC=0
EDGE_PARAMS_lv_sched      := $(EDGE_CORE)
EDGE_PARAMS_lv_regs       := $(EDGE_CORE) AXI_DW=128
EDGE_PARAMS_lv_axi_fabric := AXI_DW=128
EDGE_PARAMS_lv_writeback  := HAS_RC=0
$(foreach u,lv_cabac lv_cavlc lv_intra lv_deblock lv_mvd,$(eval EDGE_PARAMS_$(u) := MAX_WIDTH_MBS=120))

# Hold slack at the ports of a netlist, fast corner, ideal clocks
# (TOP, NETLIST, LOG). A missing PORT_HOLD line fails the target.
STA         ?= sta
PORT_HOLD    = HOLD_TOP=$(1) HOLD_NETLIST=$(2) HOLD_SDC=$(SDC) $(STA) -no_splash -exit syn/port_hold.tcl \
               > $(3) 2>&1 || { tail -5 $(3); exit 1; }; grep '^PORT_HOLD' $(3)

synth: synth-ram
	mkdir -p $(BUILD)/synth
	$(SYNTH) lv_vdec_full $(RTL_FULL) $(SDC) $(BUILD)/synth $(SYNTH_THREADS) \
	    > $(BUILD)/synth/lv_vdec_full.log 2>&1 || { tail -20 $(BUILD)/synth/lv_vdec_full.log; exit 1; }
	grep -A1 '^SUMMARY' $(BUILD)/synth/lv_vdec_full.log
	$(call PORT_HOLD,lv_vdec_full,$(BUILD)/synth/lv_vdec_full.v,$(BUILD)/synth/lv_vdec_full_hold.log)

# The edge build, whole, in a folder of its own
synth-edge: synth-ram
	mkdir -p $(BUILD)/synth/edge
	$(SYNTH) lv_vdec_edge $(RTL_EDGE) $(SDC) $(BUILD)/synth/edge $(SYNTH_THREADS) \
	    > $(BUILD)/synth/edge/lv_vdec_edge.log 2>&1 || { tail -20 $(BUILD)/synth/edge/lv_vdec_edge.log; exit 1; }
	grep -A1 '^SUMMARY' $(BUILD)/synth/edge/lv_vdec_edge.log
	$(call PORT_HOLD,lv_vdec_edge,$(BUILD)/synth/edge/lv_vdec_edge.v,$(BUILD)/synth/edge/lv_vdec_edge_hold.log)

# The RAM wrappers with macros, against a plain array in the simulator
synth-ram:
	mkdir -p $(BUILD)/synth
	$(SIM) -F syn/check/files.f --top tb_ram_map --seed 1 > $(BUILD)/synth/ram_map.log 2>&1; \
	    rc=$$?; tail -1 $(BUILD)/synth/ram_map.log; \
	    [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/synth/ram_map.log

# One unit of the full build, each in its own folder (make -j4 synth-units)
UNIT_THREADS ?= 1

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

synth-unit-%:
	mkdir -p $(BUILD)/synth/$*
	$(SYNTH) $* $(RTL_FULL) $(SDC) $(BUILD)/synth/$* $(UNIT_THREADS) \
	    > $(BUILD)/synth/$*/$*.log 2>&1 || { tail -20 $(BUILD)/synth/$*/$*.log; exit 1; }
	grep -A1 '^SUMMARY' $(BUILD)/synth/$*/$*.log
	$(call PORT_HOLD,$*,$(BUILD)/synth/$*/$*.v,$(BUILD)/synth/$*/$*_hold.log)

# One unit at its edge-build parameters (make -j2 synth-edge-units)
.PHONY: synth-edge-units
synth-edge-units: $(addprefix synth-edge-unit-,$(EDGE_UNITS))

synth-edge-unit-%:
	mkdir -p $(BUILD)/synth/edge_units/$*
	$(SYNTH) $* $(RTL_FULL) $(SDC) $(BUILD)/synth/edge_units/$* $(UNIT_THREADS) $(EDGE_PARAMS_$*) \
	    > $(BUILD)/synth/edge_units/$*/$*.log 2>&1 || { tail -20 $(BUILD)/synth/edge_units/$*/$*.log; exit 1; }
	grep -A1 '^SUMMARY' $(BUILD)/synth/edge_units/$*/$*.log
	$(call PORT_HOLD,$*,$(BUILD)/synth/edge_units/$*/$*.v,$(BUILD)/synth/edge_units/$*/$*_hold.log)

# ----------------------------------------------------------------------------
# Equivalence of a unit's netlist with its RTL (outside CI)
# ----------------------------------------------------------------------------
# equiv-NAME proves the netlist of synth-unit-NAME, synthesized first if it is
# missing. equiv-routed proves the routed netlist of the last make pnr, with
# the hints of its synthesis. equiv-edge-NAME proves the netlist of
# synth-edge-unit-NAME. Only a proof passes; no answer fails.
.PHONY: equiv-routed equiv-edge-units

equiv-edge-units: $(addprefix equiv-edge-,$(EDGE_UNITS))

equiv-edge-%:
	test -f $(BUILD)/synth/edge_units/$*/$*.v || $(MAKE) synth-edge-unit-$*
	bash tools/lv_equiv.sh $* $(RTL_FULL) $(BUILD)/synth/edge_units/$* $(EDGE_PARAMS_$*)

equiv-%:
	test -f $(BUILD)/synth/$*/$*.v || $(MAKE) synth-unit-$*
	bash tools/lv_equiv.sh $* $(RTL_FULL) $(BUILD)/synth/$*

# An empty NETLIST would prove the synthesized netlist in its place, so a
# layout without a routed netlist fails here.
ROUTED_NETLIST = $(firstword $(wildcard $(PNR_DIR)/results/asap7/*/base/6_final.v))

equiv-routed:
	test -n "$(ROUTED_NETLIST)" || { echo "no routed netlist in $(PNR_DIR)"; exit 1; }
	NETLIST=$(ROUTED_NETLIST) bash tools/lv_equiv.sh $(PNR_TOP) $(RTL_FULL) $(PNR_DIR)/synth $(PNR_PARAMS)

# ----------------------------------------------------------------------------
# Simulation of the synthesized edge netlist (outside CI, after synth-edge)
# ----------------------------------------------------------------------------
# gls-edge runs the top-level stream tests of GLS_TESTS (CABAC I and P
# pictures) on the netlist with the cell and macro models, and gls-reset
# starts the netlist from X, holds reset and checks that every control output
# is known when reset ends.
GLS_TESTS   ?= edge_i_cabac edge_p_cabac
GLS_NETLIST ?= $(BUILD)/synth/edge/lv_vdec_edge.v
GLS_DIR     := $(abspath $(BUILD))/gls
CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MODELS  := $(addprefix -v ,$(wildcard $(CELL_DIR)/*_RVT_*.v) $(CELL_DIR)/empty.v \
               $(wildcard syn/models/*.v))
GLS_TB      := dv/tb/top/tb_axil_master.sv dv/tb/top/tb_axi_dram.sv dv/tb/top/tb_top.sv

.PHONY: gls-edge gls-reset

gls-edge: $(addprefix gls-test-,$(GLS_TESTS))

gls-test-%:
	test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST): run make synth-edge"; exit 1; }
	mkdir -p $(GLS_DIR)/$*
	dv/tb/$*/prep $(GLS_DIR)/$* > $(GLS_DIR)/$*/prep.log 2>&1
	rc=0; $(SIM) $(SIM_GATE) +define+LV_TB_EDGE +incdir+rtl/include $(GLS_MODELS) $(GLS_NETLIST) \
	    $(GLS_TB) dv/tb/$*/tb_$*.sv --top tb_$* --seed 1 \
	    +out_dir=$(GLS_DIR)/$* > $(GLS_DIR)/$*/sim.log 2>&1 || rc=$$?; \
	    tail -3 $(GLS_DIR)/$*/sim.log; \
	    [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(GLS_DIR)/$*/sim.log

gls-reset:
	test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST): run make synth-edge"; exit 1; }
	mkdir -p $(GLS_DIR)/reset
	rc=0; $(SIM) $(SIM_GATE) $(GLS_MODELS) $(GLS_NETLIST) syn/check/tb_reset_x.sv \
	    --top tb_reset_x --seed 1 > $(GLS_DIR)/reset/sim.log 2>&1 || rc=$$?; \
	    grep -E '^(X on|data output|TEST)' $(GLS_DIR)/reset/sim.log | tail -20; \
	    [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $(GLS_DIR)/reset/sim.log

# ----------------------------------------------------------------------------
# Layout of one block under the stock flow (outside CI)
# ----------------------------------------------------------------------------
# PNR_TOP names the block and PNR_PARAMS its parameters, by default those of
# the edge build. The flow stops at
# PNR_TIME seconds, and the check then fails with the step it reached.
# PNR_NAME names the run's folder, so that runs of one block can go side by
# side, PNR_MACRO_PINS=0 lays the macros out with the platform's settings,
# and PNR_UTIL sets the core utilization in percent.
PNR_TOP     ?= lv_cavlc
PNR_PARAMS  ?= $(EDGE_PARAMS_$(PNR_TOP))
PNR_CORES   ?= 4
PNR_TIME    ?= 5400
PNR_NAME    ?= $(PNR_TOP)
PNR_MACRO_PINS ?= 1
PNR_UTIL    ?= 45
PNR_DIR     := $(abspath $(BUILD))/pnr/$(PNR_NAME)
LAYOUT_DEADLINE := $(shell echo $$(( $$(date +%s) + $(PNR_TIME) )))

pnr:
	mkdir -p $(PNR_DIR)/synth
	$(SYNTH) $(PNR_TOP) $(RTL_FULL) $(SDC) $(PNR_DIR)/synth $(SYNTH_THREADS) $(PNR_PARAMS) \
	    > $(PNR_DIR)/synth/$(PNR_TOP).log 2>&1 || { tail -20 $(PNR_DIR)/synth/$(PNR_TOP).log; exit 1; }
	grep -A1 '^SUMMARY' $(PNR_DIR)/synth/$(PNR_TOP).log
	cd $(PNR_DIR) && rc=0; timeout -k 60 $$(( $(LAYOUT_DEADLINE) - $$(date +%s) + 300 )) \
	    $(MAKE) -f $(FLOW_HOME)/Makefile $(LAYOUT_FLOW) \
	    DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(PNR_CORES) \
	    PNR_TOP=$(PNR_TOP) PNR_MACRO_PINS=$(PNR_MACRO_PINS) PNR_UTIL=$(PNR_UTIL) PNR_NETLIST=$(PNR_DIR)/synth/$(PNR_TOP).v PNR_SDC=$(CURDIR)/$(SDC) \
	    > $(PNR_DIR)/flow.log 2>&1 || rc=$$?; echo $$rc > $(PNR_DIR)/flow.exit
	bash syn/pnr_check.sh $(PNR_DIR) $$(cat $(PNR_DIR)/flow.exit)

clean:
	rm -rf $(BUILD)

format:
	$(FORMAT) $(shell find rtl -name '*.v')
