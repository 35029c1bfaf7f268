# ============================================================================
# Makefile : build, lint, test and sign-off targets
# ============================================================================

BUILD      ?= build
RTL_F      := rtl/crw_rtl.f
TB_F       := dv/crw_tb.f
TOP        := crw_top
JOBS       ?= $(shell nproc)

VERILATOR  ?= verilator
SLANG      ?= slang

include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang test test-unit test-top elab model synth clean

all: lint test elab

# ---------------------------------------------------------------- lint
# Both shipped builds are linted: the simulation build with the behavioural
# RAM model and the synthesis build with the SRAM macro views.
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) rtl/lint/crw_waivers.vlt
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -DSYNTHESIS -f $(RTL_F) \
	  rtl/lint/crw_macro_stub.v rtl/lint/crw_waivers.vlt

lint-slang:
	$(SLANG) --quiet -Weverything --top $(TOP) -f $(RTL_F)
	$(SLANG) --quiet -Weverything --top $(TOP) -DSYNTHESIS -f $(RTL_F) rtl/lint/crw_macro_stub.v

# ---------------------------------------------------------------- tests
test: test-unit test-top
	@$(SUMMARY) $(BUILD)/test

test-unit:
	@$(RUN_TESTS) unit dv/tests/unit.list $(BUILD)/test $(JOBS)

test-top:
	@$(RUN_TESTS) top dv/tests/tests.list $(BUILD)/test $(JOBS)

# ---------------------------------------------------------------- design checks
elab:
	$(ELAB)

model:
	dv/model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)
