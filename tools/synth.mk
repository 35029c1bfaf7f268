# ============================================================================
# synth.mk : Whole-design synthesis at the slow corner
# ============================================================================

SYNTH_TOP   ?= crw_top
SYNTH_FILES ?= rtl/crw_rtl.f
SYNTH_SDC   ?= syn/crw_top.sdc
SYNTH_DIR   ?= build/synth

.PHONY: synth

# The run fails when the tool fails, when its closing timing note is missing,
# or when that note reports the clock as missed.
synth:
	@test -n "$(PDK_ROOT)" || { echo "synth: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	gatesyn tools/synth.tcl $(SYNTH_TOP) $(SYNTH_FILES) $(SYNTH_SDC) $(SYNTH_DIR) \
	    > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -h 'FLOW-040\|FLOW-046' $(SYNTH_DIR)/synth.log
	@grep -h -A1 '^worst slack\|^tns' $(SYNTH_DIR)/timing.rpt || true
	@grep -q 'FLOW-040.* is met ' $(SYNTH_DIR)/synth.log || { echo "synth: clock not met"; exit 1; }
