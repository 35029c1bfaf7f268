// ============================================================================
// crw_rst_sync.v : Reset synchronizer wrapper
// ============================================================================

module crw_rst_sync (
    clk,
    rst_ni,
    rst_no
);

  // verilog_format: off
  input  wire  clk;
  input  wire  rst_ni;
  output wire  rst_no;
  // verilog_format: on

  // ---------------------------------------------------------------- two-flop synchronizer
  // Both edges of the reset are taken through the flops, with no asynchronous
  // clear, so the SRAM inputs never move inside a setup window when reset asserts.
  // The output drives the asynchronous reset of every unit flop.
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk) begin
    sync_q <= {sync_q[0], rst_ni};
  end

  assign rst_no = sync_q[1];

endmodule
