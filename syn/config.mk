# ============================================================================
# config.mk : Layout settings of crw_top on IHP SG13G2
# ============================================================================

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
CELL_DIR  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_DIR  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAMS     = RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_4096x8_c3_bm_bist

# ---------------------------------------------------------------- design
export DESIGN_NAME      = crw_top
export DESIGN_NICKNAME  = crw_top
export PLATFORM         = ihp-sg13g2
export SDC_FILE         = $(SYN_DIR)/crw_top.sdc

# ---------------------------------------------------------------- corners and macros
# The cell timing is taken from the PDK, as in synthesis and the equivalence
# check, because the copy in the flow's platform is an older revision.
export CORNERS               = slow fast
export SLOW_LIB_FILES        = $(CELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(ADDITIONAL_SLOW_LIBS)
export FAST_LIB_FILES        = $(CELL_DIR)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib $(ADDITIONAL_FAST_LIBS)
export TYP_LIB_FILES         = $(CELL_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib $(ADDITIONAL_TYP_LIBS)
export ADDITIONAL_LEFS       = $(foreach sram,$(SRAMS),$(SRAM_DIR)/lef/$(sram).lef)
export ADDITIONAL_SLOW_LIBS  = $(foreach sram,$(SRAMS),$(SRAM_DIR)/lib/$(sram)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS   = $(foreach sram,$(SRAMS),$(SRAM_DIR)/lib/$(sram)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS  = $(foreach sram,$(SRAMS),$(SRAM_DIR)/lib/$(sram)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS        = $(foreach sram,$(SRAMS),$(SRAM_DIR)/gds/$(sram).gds)

# ---------------------------------------------------------------- floorplan
# Two rows of four banks, three macros a bank, face a channel of standard
# cells 600 um high. The core sits 20 um inside the die, which the power ring
# needs.
export DIE_AREA             = 0 0 4590 1940
export CORE_AREA            = 20 20 4570 1920
export MACRO_PLACE_HALO     = 20 20
export MACRO_PLACEMENT_TCL  = $(SYN_DIR)/macro_place.tcl
export TAPCELL_TCL          = $(SYN_DIR)/tapcell.tcl
export PDN_TCL              = $(SYN_DIR)/pdn.tcl

# Ports stay on the left and right edges beside the channel, because the
# macros block Metal3 and part of Metal4.
export PLACE_PINS_ARGS      = -exclude top:* -exclude bottom:* \
                              -exclude left:0-690 -exclude left:1250-1940 \
                              -exclude right:0-690 -exclude right:1250-1940

# ---------------------------------------------------------------- placement and timing
export PLACE_DENSITY        = 0.60
export HOLD_SLACK_MARGIN    = 0.2
export SETUP_SLACK_MARGIN   = 0.0

# The routing stage clears HOLD_SLACK_MARGIN, so the hold repair on the
# detailed routes reads this copy.
export ROUTE_HOLD_MARGIN    = $(HOLD_SLACK_MARGIN)

export PRE_CTS_TCL           = $(SYN_DIR)/reset_arcs.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(SYN_DIR)/reset_arcs.tcl
export PRE_DETAIL_ROUTE_TCL  = $(SYN_DIR)/reset_arcs.tcl
export POST_DETAIL_ROUTE_TCL = $(SYN_DIR)/route_hold.tcl
export PRE_FINAL_REPORT_TCL  = $(SYN_DIR)/reset_arcs.tcl

# ---------------------------------------------------------------- finishing
# Fill cells only, because the decap cells break rule M1.b.
export FILL_CELLS            = sg13g2_fill_1 sg13g2_fill_2
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl

# ---------------------------------------------------------------- netlist for LVS
export CDL_FILE              = $(CELL_DIR)/cdl/sg13g2_stdcell.cdl $(foreach sram,$(SRAMS),$(SRAM_DIR)/cdl/$(sram).cdl)
