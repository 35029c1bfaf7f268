// ============================================================================
// RM_IHPSG13_1P_4096x16_c3_bm_bist.sv : SRAM macro model for netlist tests
// ============================================================================

`timescale 1ns / 1ps

module RM_IHPSG13_1P_4096x16_c3_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [11:0] A_ADDR,
    input  wire [15:0] A_DIN,
    input  wire        A_DLY,
    output wire [15:0] A_DOUT,
    input  wire [15:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [11:0] A_BIST_ADDR,
    input  wire [15:0] A_BIST_DIN,
    input  wire [15:0] A_BIST_BM
);

  localparam int ROWS = 4096;

  logic [15:0] memory [ROWS];
  logic [15:0] dout_q;
  int          unknown_accesses;

  assign A_DOUT = dout_q;

  // Inputs are taken as they were just before the edge. In a zero-delay
  // netlist the registers that drive the address and enables change in the
  // same time step as the clock, and an edge-triggered process could see
  // either value.
  clocking cb @(posedge A_CLK);
    default input #1step;
    input A_MEN, A_WEN, A_REN, A_ADDR, A_DIN, A_BM, A_BIST_EN;
  endclocking

  // ---------------------------------------------------------------- corruption
  // An unknown enable or address can write anywhere, so every bit it may
  // have written turns unknown, and so does the output of a possible read.
  function automatic bit may_match(int row, logic [11:0] addr);
    for (int i = 0; i < 12; i++) begin
      if ((addr[i] === 1'b0 || addr[i] === 1'b1) && addr[i] !== row[i]) return 0;
    end
    return 1;
  endfunction

  function automatic void corrupt(bit may_write, bit may_read, logic [11:0] addr, logic [15:0] bm);
    logic [15:0] hit;
    for (int i = 0; i < 16; i++) hit[i] = (bm[i] === 1'b0) ? 1'b0 : 1'bx;
    unknown_accesses++;
    if (unknown_accesses <= 4)
      $display("%m: access with unknown control or address at %0t", $time);
    if (may_write) begin
      for (int row = 0; row < ROWS; row++) begin
        if (may_match(row, addr)) memory[row] = memory[row] ^ hit;
      end
    end
    if (may_read) dout_q <= 'x;
  endfunction

  final begin
    if (unknown_accesses > 0)
      $display("%m: %0d accesses with unknown control or address", unknown_accesses);
  end

  // ---------------------------------------------------------------- port A
  always @(cb) begin
    logic        men, wen, ren;
    logic [11:0] addr;
    logic [15:0] din, bm, merged;
    men  = cb.A_MEN;
    wen  = cb.A_WEN;
    ren  = cb.A_REN;
    addr = cb.A_ADDR;
    din  = cb.A_DIN;
    bm   = cb.A_BM;
    if (cb.A_BIST_EN !== 1'b0) begin
      $error("%m: BIST enable is %b at %0t", cb.A_BIST_EN, $time);
    end else if (men !== 1'b0) begin
      if ($isunknown({men, wen, ren}) || ((wen !== 1'b0 || ren !== 1'b0) && $isunknown(addr))) begin
        corrupt(wen !== 1'b0, ren !== 1'b0, addr, bm);
      end else if (wen) begin
        merged       = (memory[addr] & ~bm) | (din & bm);
        memory[addr] = merged;
        if (ren) dout_q <= merged;
      end else if (ren) begin
        dout_q <= memory[addr];
      end
    end
  end

endmodule
