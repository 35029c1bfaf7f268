// ============================================================================
// crw_axs_formal.sv : Proof harness for the AXI slave
// ============================================================================

module crw_axs_formal #(
    parameter int ID_W = 2
) (
    input logic            clk,
    input logic [ID_W-1:0] awid,
    input logic [31:0]     awaddr,
    input logic [7:0]      awlen,
    input logic [2:0]      awsize,
    input logic [1:0]      awburst,
    input logic            awvalid,
    input logic [63:0]     wdata,
    input logic [7:0]      wstrb,
    input logic            wvalid,
    input logic            bready,
    input logic [ID_W-1:0] arid,
    input logic [31:0]     araddr,
    input logic [7:0]      arlen,
    input logic [2:0]      arsize,
    input logic [1:0]      arburst,
    input logic            arvalid,
    input logic            rready,
    input logic [1:0]      dma_gnt,
    input logic [63:0]     dma_rdata
);

  // ---------------------------------------------------------------- reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_ni = started;

  // ---------------------------------------------------------------- design
  logic            awready;
  logic            wready;
  logic [ID_W-1:0] bid;
  logic            bvalid;
  logic            arready;
  logic [ID_W-1:0] rid;
  logic            rlast;
  logic            rvalid;
  logic [1:0]      dma_valid;
  logic            dma_we;
  logic [1:0]      dma_rvalid;

  crw_axs #(
      .AXI_ID_W(ID_W)
  ) dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock (1'b0),
      .s_axi_awcache(4'h0),
      .s_axi_awprot (3'h0),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'h0),
      .s_axi_arprot (3'h0),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .dma_valid    (dma_valid),
      .dma_we       (dma_we),
      .dma_dwaddr   (),
      .dma_wdata    (),
      .dma_wstrb    (),
      .dma_gnt      (dma_gnt),
      .dma_rvalid   (dma_rvalid),
      .dma_rdata    (dma_rdata)
  );

  wire aw_hs = awvalid && awready;
  wire w_hs  = wvalid && wready;
  wire b_hs  = bvalid && bready;
  wire ar_hs = arvalid && arready;
  wire r_hs  = rvalid && rready;

  // ==========================================================================
  // Master and crossbar behaviour assumed
  // ==========================================================================

  logic            aw_wait_q;
  logic            ar_wait_q;
  logic [ID_W+45:0] aw_q;
  logic [ID_W+45:0] ar_q;
  logic [1:0]      read_gnt_q [0:1];

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      aw_wait_q     <= 1'b0;
      ar_wait_q     <= 1'b0;
      read_gnt_q[0] <= 2'b00;
      read_gnt_q[1] <= 2'b00;
    end else begin
      aw_wait_q     <= awvalid && !awready;
      ar_wait_q     <= arvalid && !arready;
      read_gnt_q[0] <= dma_gnt & dma_valid & {2{!dma_we}};
      read_gnt_q[1] <= read_gnt_q[0];
    end
    aw_q <= {awid, awaddr, awlen, awsize, awburst};
    ar_q <= {arid, araddr, arlen, arsize, arburst};
  end

  always_comb begin
    if (rst_ni) begin
      if (aw_wait_q) assume (awvalid && {awid, awaddr, awlen, awsize, awburst} == aw_q);
      if (ar_wait_q) assume (arvalid && {arid, araddr, arlen, arsize, arburst} == ar_q);
      assume ((dma_gnt & ~dma_valid) == 2'b00);
      // Data, high address bits and lengths past 16 beats change no count or
      // order, so they are fixed to keep the check fast.
      assume (awaddr[31:8] == 24'd0 && araddr[31:8] == 24'd0);
      assume (awlen[7:4] == 4'd0 && arlen[7:4] == 4'd0);
      assume (wdata == 64'd0 && dma_rdata == 64'd0);

      // Each side is checked with the other side idle, which keeps the depth
      // reachable. Both sides together run in simulation.
`ifdef CRW_FORMAL_WRITE
      assume (!arvalid);
`endif
`ifdef CRW_FORMAL_READ
      assume (!awvalid && !wvalid);
`endif
      assume (dma_rvalid == read_gnt_q[1]);
    end else begin
      assume (!awvalid && !wvalid && !arvalid);
    end
  end

  // ==========================================================================
  // Reference queues of accepted bursts
  // ==========================================================================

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

  always_ff @(posedge clk) begin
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
        wq_id[wq_tail_q]  <= awid;
        wq_len[wq_tail_q] <= awlen;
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
        rq_id[rq_tail_q]  <= arid;
        rq_len[rq_tail_q] <= arlen;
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

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
`ifdef CRW_FORMAL_WRITE
      // ---------------------------------------------------------------- write side
      a_w_in_burst:   assert (!w_hs || wq_data_q != wq_tail_q);
      a_b_after_data: assert (!bvalid || wq_resp_q != wq_data_q);
      a_b_order:      assert (!bvalid || bid == wq_id[wq_resp_q]);
      a_w_outst:      assert (3'(wq_tail_q - wq_resp_q) <= 3'd4);
`endif
`ifdef CRW_FORMAL_READ

      // ---------------------------------------------------------------- read side
      a_r_in_burst:   assert (!rvalid || rq_head_q != rq_tail_q);
      a_r_order:      assert (!rvalid || rid == rq_id[rq_head_q]);
      a_r_last:       assert (!rvalid || rlast == (r_beat_q == rq_len[rq_head_q]));
      a_r_outst:      assert (3'(rq_tail_q - rq_head_q) <= 3'd4);
`endif
    end
  end

endmodule
