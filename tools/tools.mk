# ============================================================================
# tools.mk : simulator, synthesis and equivalence tool commands
# ============================================================================

POPPY      ?= poppy
GATESYN    ?= gatesyn

RUN_TESTS  := tools/run_tests.sh
SUMMARY    := tools/run_tests.sh summary

ELAB       = $(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(RTL_F) rtl/lint/crw_macro_stub.v

-include tools/synth.mk
