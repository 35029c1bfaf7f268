# ============================================================================
# Makefile : build, lint, test and sign-off targets
# ============================================================================

BUILD      ?= build
RTL_F      := rtl/crw_rtl.f
TB_F       := dv/tb/crw_tb.f
TOP        := crw_top
JOBS       ?= $(shell nproc)

VERILATOR  ?= verilator
SLANG      ?= slang

include tools/tools.mk

.PHONY: all lint lint-verilator lint-slang test test-unit test-top elab model formal coverage mutants isa format clean

all: lint test elab

# ---------------------------------------------------------------- lint
# Both shipped builds are linted: the simulation build with the behavioural
# RAM model and the synthesis build with the SRAM macro views.
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/crw_waivers.vlt -f $(RTL_F)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -DSYNTHESIS rtl/lint/crw_waivers.vlt -f $(RTL_F) \
	  rtl/lint/RM_IHPSG13_1P_4096x16_c3_bm_bist.v rtl/lint/RM_IHPSG13_1P_4096x8_c3_bm_bist.v

lint-slang:
	$(SLANG) --quiet -Wextra -Werror --top $(TOP) -f $(RTL_F)
	$(SLANG) --quiet -Wextra -Werror --top $(TOP) -DSYNTHESIS -f $(RTL_F) rtl/lint/RM_IHPSG13_1P_4096x16_c3_bm_bist.v \
	  rtl/lint/RM_IHPSG13_1P_4096x8_c3_bm_bist.v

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

formal:
	formal/run.sh $(BUILD)/formal

coverage:
	dv/cov/run_coverage.sh $(BUILD)/cov

mutants:
	$(RUN_MUTANTS) dv/mutants/enabled_units.txt

# Regenerates the committed instruction-set traces (outside CI).
isa:
	dv/isa/run_isa.sh $(BUILD)/isa

# ---------------------------------------------------------------- formatting
# The non-ANSI port declarations are kept in hand-aligned columns between
# format-off markers, because the formatter aligns only ANSI port lists.
FORMAT_FLAGS := --module_net_variable_alignment=align --named_port_alignment=align \
                --named_parameter_alignment=align --case_items_alignment=align

format:
	verible-verilog-format --inplace $(FORMAT_FLAGS) $(filter-out +incdir+%,$(shell cat $(RTL_F)))

clean:
	rm -rf $(BUILD)
