// ============================================================================
// crw_bank_chk.sv : Bound assertions for the bank controller
// ============================================================================

module crw_bank_chk (
    input logic        clk,
    input logic        rst_ni,
    input logic        req,
    input logic        we,
    input logic        rmw,
    input logic [11:0] row,
    input logic [31:0] wdata,
    input logic [3:0]  wmask,
    input logic [31:0] rdata,
    input logic        rmw_active,
    input logic [31:0] ram_rdata,
    input logic [31:0] rmw_result
);

  `include "crw_chk_reset.svh"

  default clocking cb @(posedge clk);
  endclocking

  // The reset is sampled here only to disable the assertions.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------- request rules
  a_no_req_in_rmw: assert property (!(req && rmw_active));
  a_rmw_is_read:   assert property (!(req && we && rmw));
  a_rmw_follows:   assert property (req && rmw |=> rmw_active);
  a_rmw_cause:     assert property (rmw_active |-> $past(req && rmw));

  // ---------------------------------------------------------------- output register
  logic read_pending;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= req && !we;
    end
  end

  a_rdata_holds:   assert property (!read_pending |=> $stable(rdata));

  // ---------------------------------------------------------------- shadow memory
  // Bytes never written since the start of the run are unknown and not compared.
  // The shadow is not cleared by reset, like the RAM behind it. A read still
  // in flight when reset asserts is dropped with the pipeline. Writes from a
  // random start state before the first reset leave their rows unknown.
  logic [31:0] shadow_data [0:4095];
  logic [3:0]  shadow_known[0:4095];
  logic [11:0] rmw_row;

  logic        expect_valid [1:2];
  logic [31:0] expect_data  [1:2];
  logic [31:0] expect_mask  [1:2];

  initial begin
    for (int r = 0; r < 4096; r++) begin
      shadow_known[r] = 4'b0000;
    end
  end

  function automatic logic [31:0] byte_mask(input logic [3:0] mask);
    for (int k = 0; k < 4; k++) begin
      byte_mask[k*8+:8] = {8{mask[k]}};
    end
  endfunction

  always @(posedge clk) begin
    if (req && we && reset_seen) begin
      shadow_data[row]  <= (shadow_data[row] & ~byte_mask(wmask)) | (wdata & byte_mask(wmask));
      shadow_known[row] <= shadow_known[row] | wmask;
    end
    if (req && rmw) begin
      rmw_row <= row;
    end
    if (rmw_active && reset_seen) begin
      shadow_data[rmw_row]  <= rmw_result;
      shadow_known[rmw_row] <= 4'b1111;
    end

    expect_data[1] <= shadow_data[row];
    expect_mask[1] <= byte_mask(shadow_known[row]);
    expect_data[2] <= expect_data[1];
    expect_mask[2] <= expect_mask[1];
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid[1] <= 1'b0;
      expect_valid[2] <= 1'b0;
    end else begin
      expect_valid[1] <= req && !we;
      expect_valid[2] <= expect_valid[1];
    end
  end

  a_macro_data: assert property (
      expect_valid[1] |-> ((ram_rdata ^ expect_data[1]) & expect_mask[1]) == 32'd0);
  a_read_data:  assert property (
      expect_valid[2] |-> ((rdata ^ expect_data[2]) & expect_mask[2]) == 32'd0);

  // ---------------------------------------------------------------- cover points
  c_rmw:          cover property (req && rmw ##1 rmw_active ##1 req && !we);
  c_byte_write:   cover property (req && we && wmask != 4'hf && wmask != 4'h0);
  c_read_after_w: cover property (req && we ##1 req && !we);

endmodule

bind crw_bank crw_bank_chk u_bank_chk (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .req       (req),
    .we        (we),
    .rmw       (rmw),
    .row       (row),
    .wdata     (wdata),
    .wmask     (wmask),
    .rdata     (rdata),
    .rmw_active(rmw_active),
    .ram_rdata (ram_rdata),
    .rmw_result(rmw_result)
);
