# ============================================================================
# tools.mk : simulator, synthesis, layout and equivalence tool commands
# ============================================================================

POPPY      ?= poppy
GATESYN    ?= gatesyn

RUN_TESTS  := tools/run_tests.sh
SUMMARY    := tools/run_tests.sh summary
RUN_MUTANTS := tools/run_mutants.sh

ELAB       = $(GATESYN) lint --top $(TOP) --rules chip --no-latches --ours rtl/lint/RM_IHPSG13_1P_4096x16_c3_bm_bist.v --ours rtl/lint/RM_IHPSG13_1P_4096x8_c3_bm_bist.v --empty-blackboxes -f $(RTL_F)

-include tools/synth.mk
-include tools/pnr.mk
