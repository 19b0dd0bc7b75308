# ============================================================================
# Makefile : lint, test, elaboration and models
# ============================================================================
include tools/tools.mk

BUILD      ?= build
RTL_FULL   := rtl/lv_vdec_full.f
RTL_EDGE   := rtl/lv_vdec_edge.f
TESTS      ?=

export BUILD

.PHONY: all lint test elab model clean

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
