# ============================================================================
# Makefile : lint, test, elaboration and models
# ============================================================================
include tools/tools.mk

BUILD      ?= build
RTL_FULL   := rtl/lv_vdec_full.f
RTL_EDGE   := rtl/lv_vdec_edge.f
TESTS      ?=

export BUILD

.PHONY: all lint test elab model mutants clean format

FORMAT     := verible-verilog-format --indentation_spaces=4 --column_limit=100 --inplace

all: lint test elab

# ----------------------------------------------------------------------------
# Lint of both shipped builds
# ----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -F $(RTL_FULL) --top-module lv_vdec_full
	$(VERILATOR) --lint-only -Wall -F $(RTL_EDGE) --top-module lv_vdec_edge
	$(SLANG) -q -F $(RTL_FULL) --top lv_vdec_full
	$(SLANG) -q -F $(RTL_EDGE) --top lv_vdec_edge
	python3 sw/gen_regs.py --check

# ----------------------------------------------------------------------------
# Elaboration: no unintended latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab:
	$(ELAB_LINT) --top lv_vdec_full -F $(RTL_FULL)
	$(ELAB_LINT) --top lv_vdec_edge -F $(RTL_EDGE)

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------
MODELS     := lv_fp lv_l2pipe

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
test:
	bash dv/run_tests.sh $(TESTS)

test-%:
	bash dv/run_tests.sh $*

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy against its test
# ----------------------------------------------------------------------------
mutants:
	python3 dv/mutants/mutants.py run

clean:
	rm -rf $(BUILD)

format:
	$(FORMAT) $(shell find rtl -name '*.v')
