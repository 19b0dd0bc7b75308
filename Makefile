# ============================================================================
# Makefile : lint, test, elaboration and models
# ============================================================================
include tools/tools.mk

BUILD      ?= build
RTL_FULL   := rtl/lv_vdec_full.f
RTL_EDGE   := rtl/lv_vdec_edge.f
TESTS      ?=

export BUILD

.PHONY: all lint test elab model clean format

FORMAT     := verible-verilog-format --indentation_spaces=4 --column_limit=100 --inplace

all: lint test elab

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	bash dv/run_tests.sh $(TESTS)

test-%:
	bash dv/run_tests.sh $*

clean:
	rm -rf $(BUILD)

format:
	$(FORMAT) $(shell find rtl -name '*.v')
