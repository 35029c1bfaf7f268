# ============================================================================
# synth.mk : Whole-design synthesis at the slow corner
# ============================================================================

SYNTH_TOP   ?= crw_top
SYNTH_FILES ?= rtl/crw_rtl.f
SYNTH_SDC   ?= syn/crw_top.sdc
SYNTH_DIR   ?= build/synth
SYNTH_RESET ?= dv/gate/crw_gate_reset_tb.sv
GATE_TESTS  ?= dv/gate/crw_gate_tests.list
GATE_DIR    ?= $(SYNTH_DIR)/gate

CELL_MODELS  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v \
               $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
               $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_4096x16_c3_bm_bist.v \
               $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_4096x8_c3_bm_bist.v \
               $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v

# The traffic tests take the macro models of dv/gate from the test file list.
GATE_MODELS  = $(foreach model,$(CELL_MODELS),$(if $(findstring /sg13g2_sram/,$(model)),,$(model)))

.PHONY: synth

# The sign-off figure is the worst slack of the path report at the period of
# the constraints (signoff.txt). The run fails when the tool fails, when that
# figure is missing or negative, or when the closing note of the layout
# estimate is missing or shows a period longer than the clock (the period of
# the SDC where synthesis leaves the period free). It also fails when a timing
# path or the fan-out runs from rst_ni to any SRAM macro input, and when that
# report is missing, holds a line it cannot read, or names no rst_ni port or
# no macro pin. The netlist is then simulated from unknown state through two
# resets with the kit's cell models. Every ready and valid output must be low
# while the ports are closed, known once they open, and unchanged in the
# cycle after a reset that falls late in a cycle.
# Last, the top-level tests of the gate list run on the netlist from unknown
# state, with cells without delays. They pass by the rule of make test, and
# the known-issue list does not apply to them.
synth:
	@test -n "$(PDK_ROOT)" || { echo "synth: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/signoff.txt $(SYNTH_DIR)/timing.rpt $(SYNTH_DIR)/reset_sram.rpt
	gatesyn tools/synth.tcl $(SYNTH_TOP) $(SYNTH_FILES) $(SYNTH_SDC) $(SYNTH_DIR) \
	    > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -h 'FLOW-040\|FLOW-046' $(SYNTH_DIR)/synth.log
	@awk '/^==== / { title = substr($$0, 6); next } \
	     /^Endpoint / && title != "" && $$0 !~ /, from / { sub(/^Endpoint /, ""); \
	       printf "%-32s %s\n", title, $$0; title = "" }' $(SYNTH_DIR)/timing.rpt
	@test -f $(SYNTH_DIR)/reset_sram.rpt || { echo "synth: no raw reset report"; exit 1; }
	@awk '/^reset port / { port = $$3; next } \
	     /^SRAM macros / { macros = $$3; next } \
	     /^SRAM input pins / { pins = $$4; next } \
	     /^==== / { section = substr($$0, 6); seen[section] = 1; next } \
	     section == "fan-out" && /^pin [^ ]+$$/ { reached++; \
	       printf "synth: %s reaches %s\n", port, $$2; next } \
	     section == "timing paths" && /^Endpoint [^ ]+, slack -?[0-9.]+, from [^ ]+$$/ { paths++; \
	       sub(/^Endpoint /, ""); printf "synth: path to %s\n", $$0; next } \
	     section == "timing paths" && /^no path is found$$/ { none = 1; next } \
	     { bad++; printf "synth: reset report line %d not parsed: %s\n", NR, $$0 } \
	     END { if (port != "rst_ni" || macros + 0 == 0 || pins + 0 == 0 || \
	               !seen["fan-out"] || !seen["timing paths"] || bad || (paths > 0) + none != 1) { \
	             print "synth: raw reset check could not run"; exit 1 } \
	           printf "synth: raw reset to SRAM inputs: %d timing paths, %d of %d macro input pins in its fan-out\n", \
	             paths, reached, pins; \
	           if (paths || reached) { print "synth: raw reset reaches an SRAM input"; exit 1 } }' \
	    $(SYNTH_DIR)/reset_sram.rpt
	@awk '/^signoff worst slack / { found = 1; slack = $$4 } \
	     END { if (!found) { print "synth: no sign-off figure"; exit 1 } \
	           printf "synth: sign-off worst slack %s ns\n", slack; \
	           if (slack + 0 < 0) { print "synth: clock missed"; exit 1 } }' \
	    $(SYNTH_DIR)/signoff.txt
	@awk '/FLOW-040/ { found = 1; \
	       if ($$0 ~ / is met /) ok = 1; \
	       else if (match($$0, /period comes to [0-9.]+ ns under a clock of [0-9.]+ ns/)) { \
	         split(substr($$0, RSTART, RLENGTH), word, " "); \
	         if (word[4] + 0 <= word[10] + 0) ok = 1 } \
	       else if (match($$0, /period comes to [0-9.]+ ns/)) { \
	         split(substr($$0, RSTART, RLENGTH), word, " "); \
	         if (word[4] + 0 <= period + 0) ok = 1 } } \
	     END { if (!found) { print "synth: no layout estimate"; exit 1 } \
	           if (!ok) { print "synth: layout estimate misses the clock"; exit 1 } }' \
	    period=$$(awk '$$1 == "set" && $$2 == "clock_period" { print $$3 }' $(SYNTH_SDC)) \
	    $(SYNTH_DIR)/synth.log
	$(POPPY) sim --top crw_gate_reset_tb --seed 1 -nospecify --cache $(SYNTH_DIR)/sim_cache \
	    $(SYNTH_RESET) $(SYNTH_DIR)/$(SYNTH_TOP).v $(CELL_MODELS) \
	    > $(SYNTH_DIR)/reset_sim.log 2>&1 || { tail -20 $(SYNTH_DIR)/reset_sim.log; exit 1; }
	@grep '^crw_gate_reset_tb: PASS' $(SYNTH_DIR)/reset_sim.log || \
	    { echo "synth: netlist reset check did not pass"; exit 1; }
	@rm -rf $(GATE_DIR)
	GATE_FILES="$(SYNTH_DIR)/$(SYNTH_TOP).v $(GATE_MODELS)" $(RUN_TESTS) gate $(GATE_TESTS) $(GATE_DIR) 2
	@test "$$(ls $(GATE_DIR)/*.result 2>/dev/null | wc -l)" -eq "$$(grep -cvE '^\s*(#|$$)' $(GATE_TESTS))" || \
	    { echo "synth: a netlist test left no result"; exit 1; }
	@KNOWN= $(SUMMARY) $(GATE_DIR)
