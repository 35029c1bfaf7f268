// ============================================================================
// crw_axs_props.sv : Proved AXI slave properties for simulation
// ============================================================================

module crw_axs_props #(
    parameter int ID_W = 4
) (
    input logic            clk,
    input logic            rst_ni,
    input logic [ID_W-1:0] s_axi_awid,
    input logic [7:0]      s_axi_awlen,
    input logic            s_axi_awvalid,
    input logic            s_axi_awready,
    input logic            s_axi_wvalid,
    input logic            s_axi_wready,
    input logic [ID_W-1:0] s_axi_bid,
    input logic            s_axi_bvalid,
    input logic            s_axi_bready,
    input logic [ID_W-1:0] s_axi_arid,
    input logic [7:0]      s_axi_arlen,
    input logic            s_axi_arvalid,
    input logic            s_axi_arready,
    input logic [ID_W-1:0] s_axi_rid,
    input logic            s_axi_rlast,
    input logic            s_axi_rvalid,
    input logic            s_axi_rready
);

  `include "crw_chk_reset.svh"

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  // The synchronized reset is unknown until the clock has run, so only a
  // released reset enables the assertions.
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  wire aw_hs = s_axi_awvalid && s_axi_awready;
  wire w_hs  = s_axi_wvalid && s_axi_wready;
  wire b_hs  = s_axi_bvalid && s_axi_bready;
  wire ar_hs = s_axi_arvalid && s_axi_arready;
  wire r_hs  = s_axi_rvalid && s_axi_rready;

  // ---------------------------------------------------------------- reference queues of accepted bursts
  logic [ID_W-1:0] wq_id  [0:7];
  logic [7:0]      wq_len [0:7];
  logic [2:0]      wq_tail_q;
  logic [2:0]      wq_data_q;
  logic [2:0]      wq_resp_q;
  logic [7:0]      w_beat_q;

  logic [ID_W-1:0] rq_id  [0:7];
  logic [7:0]      rq_len [0:7];
  logic [2:0]      rq_tail_q;
  logic [2:0]      rq_head_q;
  logic [7:0]      r_beat_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_tail_q <= '0;
      wq_data_q <= '0;
      wq_resp_q <= '0;
      w_beat_q  <= '0;
      rq_tail_q <= '0;
      rq_head_q <= '0;
      r_beat_q  <= '0;
    end else begin
      if (aw_hs) begin
        wq_id[wq_tail_q]  <= s_axi_awid;
        wq_len[wq_tail_q] <= s_axi_awlen;
        wq_tail_q         <= wq_tail_q + 3'd1;
      end
      if (w_hs) begin
        if (w_beat_q == wq_len[wq_data_q]) begin
          w_beat_q  <= 8'd0;
          wq_data_q <= wq_data_q + 3'd1;
        end else begin
          w_beat_q <= w_beat_q + 8'd1;
        end
      end
      if (b_hs) begin
        wq_resp_q <= wq_resp_q + 3'd1;
      end

      if (ar_hs) begin
        rq_id[rq_tail_q]  <= s_axi_arid;
        rq_len[rq_tail_q] <= s_axi_arlen;
        rq_tail_q         <= rq_tail_q + 3'd1;
      end
      if (r_hs) begin
        if (r_beat_q == rq_len[rq_head_q]) begin
          r_beat_q  <= 8'd0;
          rq_head_q <= rq_head_q + 3'd1;
        end else begin
          r_beat_q <= r_beat_q + 8'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- write side
  p_w_in_burst:   assert property (w_hs |-> wq_data_q != wq_tail_q);
  p_b_after_data: assert property (s_axi_bvalid |-> wq_resp_q != wq_data_q);
  p_b_order:      assert property (s_axi_bvalid |-> s_axi_bid == wq_id[wq_resp_q]);
  p_w_outst:      assert property (3'(wq_tail_q - wq_resp_q) <= 3'd4);

  // ---------------------------------------------------------------- read side
  p_r_in_burst:   assert property (s_axi_rvalid |-> rq_head_q != rq_tail_q);
  p_r_order:      assert property (s_axi_rvalid |-> s_axi_rid == rq_id[rq_head_q]);
  p_r_last:       assert property (s_axi_rvalid |-> s_axi_rlast == (r_beat_q == rq_len[rq_head_q]));
  p_r_outst:      assert property (3'(rq_tail_q - rq_head_q) <= 3'd4);

endmodule

bind crw_axs crw_axs_props #(
    .ID_W(AXI_ID_W)
) u_axs_props (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .s_axi_awid   (s_axi_awid),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_bid    (s_axi_bid),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_arid   (s_axi_arid),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rlast  (s_axi_rlast),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready)
);
