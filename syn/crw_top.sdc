# ============================================================================
# crw_top.sdc : Timing constraints for crw_top
# ============================================================================

# ---------------------------------------------------------------- clock
set clock_period   15.6
set clock_margin   0.30

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_margin [get_clocks clk]

# ---------------------------------------------------------------- port clock
# The neighbouring flops of an SoC are clocked from the same tree as the
# block, so the ports are timed against a virtual clock that carries the
# insertion delay of the block's own tree (about 1.3 ns at the slow corner in
# the release layout). As source latency it survives clock propagation. The
# same figure is the ideal latency of clk before the tree exists, so that the
# input paths keep their budget in synthesis and placement.
set tree_latency   1.30

create_clock -name port_clk -period $clock_period
set_clock_uncertainty $clock_margin [get_clocks port_clk]
set_clock_latency -source $tree_latency [get_clocks port_clk]
set_clock_latency $tree_latency [get_clocks clk]

# ---------------------------------------------------------------- port budgets
# Maximum delays leave the block most of C0 for decode, arbitration and the
# SRAM setup, and most of C2 for the response select. Minimum delays are the
# hold budget of the neighbouring flops.
set hart_input_max    4.00
set hart_input_min    0.40
set hart_output_max   4.00
set hart_output_min   0.20
set csr_input_max     4.00
set csr_input_min     0.40
set csr_output_max    4.00
set csr_output_min    0.20
set axi_input_max     4.00
set axi_input_min     0.40
set axi_output_max    4.00
set axi_output_min    0.20
set reset_input_max   4.00
set reset_input_min   0.40
set irq_output_max    4.00
set irq_output_min    0.20

# ---------------------------------------------------------------- port groups
set hart_inputs [get_ports {
    h0_req_valid h0_req_op h0_req_tag h0_req_addr h0_req_priv h0_req_aq h0_req_rl
    h0_req_pred h0_req_succ h0_sd_valid h0_sd_tag h0_sd_data h0_cmt_valid h0_cmt_tag
    h0_sq_valid h0_sq_from
    h1_req_valid h1_req_op h1_req_tag h1_req_addr h1_req_priv h1_req_aq h1_req_rl
    h1_req_pred h1_req_succ h1_sd_valid h1_sd_tag h1_sd_data h1_cmt_valid h1_cmt_tag
    h1_sq_valid h1_sq_from}]
set hart_outputs [get_ports {
    h0_req_ready h0_rsp_valid h0_rsp_tag h0_rsp_data h0_rsp_fault h0_rsp_cause
    h1_req_ready h1_rsp_valid h1_rsp_tag h1_rsp_data h1_rsp_fault h1_rsp_cause}]

set csr_inputs [get_ports {
    h0_csr_req_valid h0_csr_req_write h0_csr_req_addr h0_csr_req_wdata
    h1_csr_req_valid h1_csr_req_write h1_csr_req_addr h1_csr_req_wdata}]
set csr_outputs [get_ports {
    h0_csr_req_ready h0_csr_rsp_valid h0_csr_rsp_rdata h0_csr_rsp_error
    h1_csr_req_ready h1_csr_rsp_valid h1_csr_rsp_rdata h1_csr_rsp_error}]

set axi_inputs [get_ports {
    s_axi_awid s_axi_awaddr s_axi_awlen s_axi_awsize s_axi_awburst s_axi_awlock
    s_axi_awcache s_axi_awprot s_axi_awvalid s_axi_wdata s_axi_wstrb s_axi_wlast
    s_axi_wvalid s_axi_bready s_axi_arid s_axi_araddr s_axi_arlen s_axi_arsize
    s_axi_arburst s_axi_arlock s_axi_arcache s_axi_arprot s_axi_arvalid s_axi_rready}]
set axi_outputs [get_ports {
    s_axi_awready s_axi_wready s_axi_bid s_axi_bresp s_axi_bvalid s_axi_arready
    s_axi_rid s_axi_rdata s_axi_rresp s_axi_rlast s_axi_rvalid}]

set reset_inputs [get_ports rst_ni]
set irq_outputs  [get_ports ecc_irq]

# ---------------------------------------------------------------- port delays
set_input_delay  -max $hart_input_max   -clock port_clk $hart_inputs
set_input_delay  -min $hart_input_min   -clock port_clk $hart_inputs
set_output_delay -max $hart_output_max  -clock port_clk $hart_outputs
set_output_delay -min $hart_output_min  -clock port_clk $hart_outputs

set_input_delay  -max $csr_input_max    -clock port_clk $csr_inputs
set_input_delay  -min $csr_input_min    -clock port_clk $csr_inputs
set_output_delay -max $csr_output_max   -clock port_clk $csr_outputs
set_output_delay -min $csr_output_min   -clock port_clk $csr_outputs

set_input_delay  -max $axi_input_max    -clock port_clk $axi_inputs
set_input_delay  -min $axi_input_min    -clock port_clk $axi_inputs
set_output_delay -max $axi_output_max   -clock port_clk $axi_outputs
set_output_delay -min $axi_output_min   -clock port_clk $axi_outputs

set_input_delay  -max $reset_input_max  -clock port_clk $reset_inputs
set_input_delay  -min $reset_input_min  -clock port_clk $reset_inputs

set_output_delay -max $irq_output_max   -clock port_clk $irq_outputs
set_output_delay -min $irq_output_min   -clock port_clk $irq_outputs

set data_inputs [all_inputs -no_clocks]

# ---------------------------------------------------------------- drive and load
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.010 [all_outputs]

# ---------------------------------------------------------------- exceptions
# None. rst_ni feeds only the first flop of the reset synchronizer, so it is
# timed like any other input and reaches no SRAM macro pin. The ports and the
# unit flops take the synchronized reset.
