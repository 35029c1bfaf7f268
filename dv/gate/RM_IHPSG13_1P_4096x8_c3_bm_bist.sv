// ============================================================================
// RM_IHPSG13_1P_4096x8_c3_bm_bist.sv : check-bit SRAM model for netlist tests
// ============================================================================

`timescale 1ns / 1ps

module RM_IHPSG13_1P_4096x8_c3_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [11:0] A_ADDR,
    input  wire [7:0]  A_DIN,
    input  wire        A_DLY,
    output wire [7:0]  A_DOUT,
    input  wire [7:0]  A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [11:0] A_BIST_ADDR,
    input  wire [7:0]  A_BIST_DIN,
    input  wire [7:0]  A_BIST_BM
);

  localparam int ROWS  = 4096;
  localparam int WIDTH = 8;

  logic [WIDTH-1:0] memory [ROWS];
  logic [WIDTH-1:0] dout_q;
  int               unknown_accesses;

  assign A_DOUT = dout_q;

  // The netlist registers that drive the port switch in the same time step
  // as the clock, so the port is sampled as it was just before the edge.
  clocking cb @(posedge A_CLK);
    default input #1step;
    input A_MEN, A_WEN, A_REN, A_ADDR, A_DIN, A_BM, A_BIST_EN;
  endclocking

  // ---------------------------------------------------------------- unknown access
  // Every row an unknown address may select loses the bits the mask may
  // write, and a possible read returns unknown data.
  function automatic bit row_possible(int row, logic [11:0] addr);
    for (int i = 0; i < 12; i++)
      if (!$isunknown(addr[i]) && addr[i] !== row[i]) return 0;
    return 1;
  endfunction

  function automatic void smear(bit may_write, bit may_read, logic [11:0] addr, logic [WIDTH-1:0] bm);
    logic [WIDTH-1:0] lost;
    for (int i = 0; i < WIDTH; i++) lost[i] = (bm[i] === 1'b0) ? 1'b0 : 1'bx;
    unknown_accesses++;
    if (unknown_accesses <= 4)
      $display("%m: access with unknown control or address at %0t", $time);
    if (may_write)
      for (int row = 0; row < ROWS; row++)
        if (row_possible(row, addr)) memory[row] = memory[row] ^ lost;
    if (may_read) dout_q <= 'x;
  endfunction

  final begin
    if (unknown_accesses > 0)
      $display("%m: %0d accesses with unknown control or address", unknown_accesses);
  end

  // ---------------------------------------------------------------- port A
  always @(cb) begin
    logic             men, wen, ren;
    logic [11:0]      addr;
    logic [WIDTH-1:0] din, bm, next;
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
        smear(wen !== 1'b0, ren !== 1'b0, addr, bm);
      end else if (wen) begin
        next         = (memory[addr] & ~bm) | (din & bm);
        memory[addr] = next;
        if (ren) dout_q <= next;
      end else if (ren) begin
        dout_q <= memory[addr];
      end
    end
  end

endmodule
