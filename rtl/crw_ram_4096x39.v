// ============================================================================
// crw_ram_4096x39.v : Bank RAM wrapper for one codeword per row
// ============================================================================

module crw_ram_4096x39 (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  `include "crw_geometry.vh"
  `include "crw_ecc.vh"

  // verilog_format: off
  input  wire                 clk;
  input  wire                 en;
  input  wire                 we;
  input  wire [CRW_ROW_W-1:0] addr;
  input  wire [CRW_CW_W-1:0]  wdata;
  output wire [CRW_CW_W-1:0]  rdata;
  // verilog_format: on

`ifdef SYNTHESIS

  localparam integer HALF_W = CRW_XLEN / 2;
  localparam integer CHECK_W = 8;

  // ---------------------------------------------------------------- data macros
  // A read is any enabled cycle without a write, so the output keeps its value
  // through writes and idle cycles. Every write is a whole codeword, so the bit
  // masks are tied on.
  wire ram_ren = en & ~we;

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_macro
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (ram_ren),
          .A_ADDR     (addr),
          .A_DIN      (wdata[half*HALF_W+:HALF_W]),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata[half*HALF_W+:HALF_W]),
          .A_BM       ({HALF_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({CRW_ROW_W{1'b0}}),
          .A_BIST_DIN ({HALF_W{1'b0}}),
          .A_BIST_BM  ({HALF_W{1'b0}})
      );
    end
  endgenerate

  // ---------------------------------------------------------------- check-bit macro
  // The eighth bit is written 0 and never read. The instance has the name of
  // the data macros, so that path reports by instance name take all three.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHECK_W-1:0] check_dout;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (CHECK_W > CRW_CHECK_W) begin : g_check
      RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (ram_ren),
          .A_ADDR     (addr),
          .A_DIN      ({1'b0, wdata[CRW_CW_W-1:CRW_XLEN]}),
          .A_DLY      (1'b1),
          .A_DOUT     (check_dout),
          .A_BM       ({CHECK_W{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({CRW_ROW_W{1'b0}}),
          .A_BIST_DIN ({CHECK_W{1'b0}}),
          .A_BIST_BM  ({CHECK_W{1'b0}})
      );
    end
  endgenerate

  assign rdata[CRW_CW_W-1:CRW_XLEN] = check_dout[CRW_CHECK_W-1:0];

`else

  // ---------------------------------------------------------------- behavioural model
  reg  [CRW_CW_W-1:0] mem_q   [0:CRW_ROWS-1];
  reg  [CRW_CW_W-1:0] rdata_q;

  // The backdoor stamps are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  time                bd_time [0:CRW_ROWS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_q[addr] <= wdata;
      end else begin
        rdata_q <= mem_q[addr];
      end
    end
  end

  assign rdata = rdata_q;

  // ---------------------------------------------------------------- power-up contents
  // Every row starts random, so most rows are not codewords.
  integer init_row;

  initial begin
    for (init_row = 0; init_row < CRW_ROWS; init_row = init_row + 1) begin
      mem_q[init_row]   = CRW_CW_W'({$urandom, $urandom});
      bd_time[init_row] = 0;
    end
  end

  // ---------------------------------------------------------------- backdoor
  // Simulation only. A change made here is stamped with the time, so that the
  // bound checker does not hold the bank to a copy it could not have seen.
  // Call these away from the rising clock edge.

  function [CRW_CW_W-1:0] bd_read;
    input [CRW_ROW_W-1:0] bd_row;
    begin
      bd_read = mem_q[bd_row];
    end
  endfunction

  task bd_write;
    input [CRW_ROW_W-1:0] bd_row;
    input [CRW_CW_W-1:0] bd_codeword;
    begin
      mem_q[bd_row]   = bd_codeword;
      bd_time[bd_row] = $time;
    end
  endtask

  // A bit number over 38 flips nothing.
  localparam [CRW_CW_BIT_W-1:0] LAST_BIT = CRW_CW_BIT_W'(CRW_CW_W - 1);

  task bd_flip;
    input [CRW_ROW_W-1:0] bd_row;
    input [CRW_CW_BIT_W-1:0] bd_bit;
    begin
      if (bd_bit <= LAST_BIT) begin
        mem_q[bd_row]   = mem_q[bd_row] ^ ({{(CRW_CW_W - 1) {1'b0}}, 1'b1} << bd_bit);
        bd_time[bd_row] = $time;
      end
    end
  endtask

`endif

endmodule
