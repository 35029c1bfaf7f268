// ============================================================================
// crw_ram_4096x32.v : Bank RAM wrapper with bit mask
// ============================================================================

module crw_ram_4096x32 (
    clk,
    en,
    we,
    addr,
    wdata,
    bmask,
    rdata
);

  `include "crw_geometry.vh"

  // verilog_format: off
  input  wire                 clk;
  input  wire                 en;
  input  wire                 we;
  input  wire [CRW_ROW_W-1:0] addr;
  input  wire [CRW_XLEN-1:0]  wdata;
  input  wire [CRW_XLEN-1:0]  bmask;
  output wire [CRW_XLEN-1:0]  rdata;
  // verilog_format: on

  localparam integer HALF_W = CRW_XLEN / 2;

`ifdef SYNTHESIS

  // ---------------------------------------------------------------- macros
  // A read is any enabled cycle without a write, so the output keeps its value
  // through writes and idle cycles.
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
          .A_BM       (bmask[half*HALF_W+:HALF_W]),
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

`else

  // ---------------------------------------------------------------- behavioural model
  reg [CRW_XLEN-1:0] mem_q   [0:CRW_ROWS-1];
  reg [CRW_XLEN-1:0] rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_q[addr] <= (mem_q[addr] & ~bmask) | (wdata & bmask);
      end else begin
        rdata_q <= mem_q[addr];
      end
    end
  end

  assign rdata = rdata_q;

`endif

endmodule
