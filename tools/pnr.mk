# ============================================================================
# pnr.mk : Layout, routed sign-off, equivalence and routed reset check
# ============================================================================

LAYPNR      ?= laypnr
EQCHECK     ?= eqcheck
PNR_CONFIG  ?= syn/config.mk
PNR_DIR     ?= build/pnr
PNR_CORES   ?= 4
PNR_EQ_WALL ?= 3600

PNR_STAGE    = ihp-sg13g2/$(SYNTH_TOP)/base
PNR_RESULTS  = $(PNR_DIR)/results/$(PNR_STAGE)
PNR_REPORTS  = $(PNR_DIR)/reports/$(PNR_STAGE)
PNR_LOGS     = $(PNR_DIR)/logs/$(PNR_STAGE)
PNR_EQ_DIR   = $(PNR_DIR)/eq
PNR_LIBS     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
               $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_4096x16_c3_bm_bist_slow_1p08V_125C.lib \
               $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_4096x8_c3_bm_bist_slow_1p08V_125C.lib

PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_DIR)) \
               OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
               SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(SYNTH_TOP).v)

.PHONY: pnr pnr-layout pnr-figures pnr-equivalence pnr-reset

# Every step runs even when an earlier one fails, so that one run gives all
# figures, and the target fails when any step fails.
pnr: synth
	@status=0; \
	$(MAKE) --no-print-directory pnr-layout      || status=1; \
	$(MAKE) --no-print-directory pnr-figures     || status=1; \
	$(MAKE) --no-print-directory pnr-equivalence || status=1; \
	$(MAKE) --no-print-directory pnr-reset       || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: sign-off failed"; exit 1; fi; \
	echo "pnr: sign-off passed"

# ---------------------------------------------------------------- layout
# The folder is cleared first, so that no report of an earlier run is read.
pnr-layout:
	@test -n "$(PDK_ROOT)"  || { echo "pnr: PDK_ROOT is not set"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f $(SYNTH_DIR)/$(SYNTH_TOP).v || { echo "pnr: no synthesized netlist"; exit 1; }
	@command -v $(LAYPNR) > /dev/null || { echo "pnr: $(LAYPNR) not found"; exit 1; }
	rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; exit 1; }

# ---------------------------------------------------------------- figures
pnr-figures:
	python3 syn/pnr_report.py $(PNR_REPORTS) $(PNR_LOGS) > $(PNR_DIR)/figures.txt; \
	    status=$$?; cat $(PNR_DIR)/figures.txt; exit $$status

# ---------------------------------------------------------------- equivalence
# The checker refuses inputs in its working folder, so they go one folder
# below it. Only exit 0 is a pass.
pnr-equivalence:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "pnr: no routed netlist"; exit 1; }
	@test -d $(SYNTH_DIR)/stages      || { echo "pnr: no synthesis stages"; exit 1; }
	@command -v $(EQCHECK) > /dev/null || { echo "pnr: $(EQCHECK) not found"; exit 1; }
	rm -rf $(PNR_EQ_DIR)
	@mkdir -p $(PNR_EQ_DIR)/in
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQ_DIR)/in/net.v
	cp -r $(SYNTH_DIR)/stages $(PNR_EQ_DIR)/in/stages
	$(GATESYN) ref --top $(SYNTH_TOP) $(foreach lib,$(PNR_LIBS),--lib $(lib)) \
	    --findings $(PNR_EQ_DIR)/in/findings.txt -o $(PNR_EQ_DIR)/in/ref.v -f $(SYNTH_FILES) \
	    > $(PNR_EQ_DIR)/ref.log 2>&1 || { tail -20 $(PNR_EQ_DIR)/ref.log; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(SYNTH_TOP)'"; \
	   echo "verilog_design2_top: '$(SYNTH_TOP)'"; \
	   echo "liberty_files:"; \
	   $(foreach lib,$(PNR_LIBS),echo "  - '$(lib)'";) \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eqcheck.log'"; } > $(PNR_EQ_DIR)/job.yaml
	cd $(PNR_EQ_DIR) && $(EQCHECK) --config job.yaml > run.log 2>&1; \
	    status=$$?; tail -5 run.log; \
	    if [ $$status -ne 0 ]; then echo "pnr: equivalence exit $$status"; exit 1; fi

# ---------------------------------------------------------------- routed reset check
pnr-reset:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "pnr: no routed netlist"; exit 1; }
	$(POPPY) sim --top crw_gate_reset_tb --seed 1 -nospecify --cache $(PNR_DIR)/sim_cache \
	    $(SYNTH_RESET) $(PNR_RESULTS)/6_final.v $(CELL_MODELS) \
	    > $(PNR_DIR)/reset_sim.log 2>&1 || { tail -20 $(PNR_DIR)/reset_sim.log; exit 1; }
	@grep '^crw_gate_reset_tb: PASS' $(PNR_DIR)/reset_sim.log || \
	    { echo "pnr: routed netlist reset check did not pass"; exit 1; }
