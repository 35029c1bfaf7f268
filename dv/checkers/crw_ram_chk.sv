// ============================================================================
// crw_ram_chk.sv : SRAM input settling in the top-level testbench
// ============================================================================

module crw_ram_chk (
    input logic        clk,
    input logic        rst_ni,
    input logic        ram_en,
    input logic        ram_we,
    input logic [11:0] ram_addr,
    input logic [38:0] ram_wdata
);

  timeunit 1ns; timeprecision 1ps;

  `include "crw_chk_reset.svh"

  // ---------------------------------------------------------------- settling
  // The top-level testbench drives its inputs up to 2.5 ns after each edge of
  // its 10 ns clock, and the registers switch at the edge. A change of the
  // RAM inputs in the last RAM_SETTLE of a cycle can therefore only come from
  // an asynchronous event, such as the raw reset reaching a valid, and would
  // fall inside the setup window of the macros. The rule also holds in reset.
  // The bank unit testbench drives at the falling edge, so this checker is
  // bound only in the top-level testbench.
  localparam realtime RAM_SETTLE = 6ns;

  realtime ram_change = 0ns;

  always @(ram_en or ram_we or ram_addr or ram_wdata) ram_change = $realtime;

  a_ram_settled: assert property (
      @(posedge clk) disable iff (!reset_seen)
      $realtime - ram_change >= RAM_SETTLE)
    else $error("RAM inputs changed %0.3f ns before the edge", $realtime - $sampled(ram_change));

endmodule

bind crw_bank crw_ram_chk u_ram_chk (
    .clk      (clk),
    .rst_ni   (rst_ni),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_wdata(ram_wdata)
);
