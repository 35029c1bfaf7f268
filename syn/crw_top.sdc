# ============================================================================
# crw_top.sdc : Timing constraints for crw_top
# ============================================================================

# ---------------------------------------------------------------- clock
set clock_period   15.6
set clock_margin   0.30

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_margin [get_clocks clk]

# ---------------------------------------------------------------- port budgets
# Maximum delays leave the block most of C0 for decode, arbitration and the
# SRAM setup, and most of C2 for the response select. Minimum delays are the
# hold budget of the neighbouring flops.
set input_max      4.00
set input_min      0.40
set output_max     4.00
set output_min     0.20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# ---------------------------------------------------------------- drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.010 [all_outputs]

# ---------------------------------------------------------------- exceptions
# None. The raw reset is timed like any other input, because it feeds only the
# reset synchronizer and the gating of the ready and valid outputs, and both
# meet the port budgets.
