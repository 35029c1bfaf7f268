// ============================================================================
// crw_axs_formal.sv : Proof harness for the AXI slave
// ============================================================================

module crw_axs_formal #(
    parameter int ID_W = 4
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
    input logic [1:0]      dma_poison,
    input logic [63:0]     dma_rdata,
    input logic [1:0]      dma_rue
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
      .dma_poison   (dma_poison),
      .dma_rvalid   (dma_rvalid),
      .dma_rdata    (dma_rdata),
      .dma_rue      (dma_rue)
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
      assume (dma_rvalid == read_gnt_q[1]);

      // Data, high address bits and lengths past 16 beats change no count or
      // order, so they are fixed to keep the check fast.
      assume (awaddr[31:8] == 24'd0 && araddr[31:8] == 24'd0);
      assume (awlen[7:4] == 4'd0 && arlen[7:4] == 4'd0);
      assume (wdata == 64'd0 && dma_rdata == 64'd0);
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
      // ---------------------------------------------------------------- write side
      a_w_in_burst:   assert (!w_hs || wq_data_q != wq_tail_q);
      a_b_after_data: assert (!bvalid || wq_resp_q != wq_data_q);
      a_b_order:      assert (!bvalid || bid == wq_id[wq_resp_q]);
      a_w_outst:      assert (3'(wq_tail_q - wq_resp_q) <= 3'd4);

      // ---------------------------------------------------------------- read side
      a_r_in_burst:   assert (!rvalid || rq_head_q != rq_tail_q);
      a_r_order:      assert (!rvalid || rid == rq_id[rq_head_q]);
      a_r_last:       assert (!rvalid || rlast == (r_beat_q == rq_len[rq_head_q]));
      a_r_outst:      assert (3'(rq_tail_q - rq_head_q) <= 3'd4);
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  // ---------------------------------------------------------------- write side
  // Accepted bursts wait in the address queue, then one is in the engine, and
  // those with every beat taken wait for their response in order. The last
  // beats still in the beat buffer or on the lane are the bursts not yet
  // marked done.
  logic       wr_busy;
  logic [2:0] wr_outst;
  logic [2:0] wr_data_resp;
  logic [2:0] wr_queued;
  logic [2:0] wr_marked;
  logic [2:0] wr_lasts;

  always_comb begin
    wr_busy      = dut.u_wr_agen.busy_q;
    wr_outst     = wq_tail_q - wq_resp_q;
    wr_data_resp = wq_data_q - wq_resp_q;
    wr_queued    = wq_tail_q - wq_data_q - 3'(wr_busy);
    wr_marked    = '0;
    for (int k = 0; k < 4; k++) wr_marked = wr_marked + 3'(dut.bq_done[k]);
    wr_lasts = 3'(dut.lane_we_q && dut.lane_valid_q != 2'b00 && dut.lane_last_q);
    for (int k = 0; k < 2; k++) begin
      if (2'(k) < dut.wb_count_q) wr_lasts = wr_lasts + 3'(dut.wb_last[dut.wb_head_q^1'(k)]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_w_count:   assert (dut.wr_outst_q == wr_outst && wr_data_resp <= wr_outst &&
                           (!wr_busy || wq_tail_q != wq_data_q));
      h_w_ready:   assert ((!dut.awready_q || dut.wr_outst_q < 3'd4) &&
                           dut.wready_q == (wr_busy && dut.wb_count_q != 2'd2));
      h_awq_count: assert (dut.awq_count_q == wr_queued &&
                           dut.awq_tail_q == dut.awq_head_q + wr_queued[1:0]);
      h_w_beat:    assert (wr_busy ? (w_beat_q <= wq_len[wq_data_q] &&
                                      dut.u_wr_agen.left_q == wq_len[wq_data_q] - w_beat_q &&
                                      dut.wr_id_q == wq_id[wq_data_q])
                                   : w_beat_q == 8'd0);
      h_wb_count:  assert (dut.wb_count_q <= 2'd2 &&
                           dut.wb_tail_q == (dut.wb_head_q ^ dut.wb_count_q[0]));
      h_bq_tail:   assert (dut.bq_tail_q == dut.bq_head_q + wr_data_resp[1:0] &&
                           dut.bq_mark_q == dut.bq_head_q + wr_marked[1:0] &&
                           wr_marked + wr_lasts == wr_data_resp);
    end
  end

  for (genvar k = 0; k < 4; k++) begin : g_write_entry
    always_comb begin
      if (rst_ni) begin
        h_awq_entry: assert (3'(k) >= wr_queued ||
                             (dut.awq_id[dut.awq_head_q+2'(k)] ==
                                  wq_id[wq_data_q+3'(wr_busy)+3'(k)] &&
                              dut.awq_len[dut.awq_head_q+2'(k)] ==
                                  wq_len[wq_data_q+3'(wr_busy)+3'(k)]));
        h_bq_entry:  assert (3'(k) >= wr_data_resp ||
                             dut.bq_id[dut.bq_head_q+2'(k)] == wq_id[wq_resp_q+3'(k)]);
        h_bq_done:   assert (dut.bq_done[dut.bq_head_q+2'(k)] == (3'(k) < wr_marked));
      end
    end
  end

  // ---------------------------------------------------------------- write reach
  // A queue counts as wrapped once its head has passed the last entry, so
  // every entry has been used and freed at least once.
  logic awq_wrapped_q;
  logic bq_wrapped_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      awq_wrapped_q <= 1'b0;
      bq_wrapped_q  <= 1'b0;
    end else begin
      if (dut.wr_load && dut.awq_head_q == 2'd3) awq_wrapped_q <= 1'b1;
      if (b_hs && dut.bq_head_q == 2'd3) bq_wrapped_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_w_outst: cover (dut.wr_outst_q == 3'd4 && awq_wrapped_q && bq_wrapped_q);
      c_w_done:  cover (dut.bq_done == 4'hf && bq_wrapped_q);
      c_wb_full: cover (dut.wb_count_q == 2'd2 && dut.lane_write);
    end
  end

  // ---------------------------------------------------------------- read side
  // The beats in the read buffer, the beat in the engine and the queued
  // bursts continue the reference stream from its head in order.
  logic       rd_busy;
  logic [2:0] rb_burst [0:3];
  logic [7:0] rb_beat  [0:3];
  logic [2:0] rd_burst;
  logic [7:0] rd_beat;
  logic [2:0] rd_base;
  logic [2:0] rd_queued;

  always_comb begin
    rd_busy  = dut.u_rd_agen.busy_q;
    rd_burst = rq_head_q;
    rd_beat  = r_beat_q;
    for (int p = 0; p < 4; p++) begin
      rb_burst[p] = rd_burst;
      rb_beat[p]  = rd_beat;
      if (3'(p) < dut.rb_count_q) begin
        if (dut.rb_last[dut.rb_head_q+2'(p)]) begin
          rd_burst = rd_burst + 3'd1;
          rd_beat  = 8'd0;
        end else begin
          rd_beat = rd_beat + 8'd1;
        end
      end
    end
    rd_base   = rd_burst + 3'(rd_busy);
    rd_queued = rq_tail_q - rd_base;
  end

  always_comb begin
    if (rst_ni) begin
      h_r_count:   assert (dut.rd_outst_q == 3'(rq_tail_q - rq_head_q) &&
                           (!dut.arready_q || dut.rd_outst_q < 3'd4) &&
                           3'(rd_base - rq_head_q) <= 3'(rq_tail_q - rq_head_q));
      h_rb_count:  assert (dut.rb_count_q <= 3'd4 &&
                           dut.rb_tail_q == dut.rb_head_q + dut.rb_count_q[1:0]);
      h_r_beat:    assert (rd_busy ? (rd_beat <= rq_len[rd_burst] &&
                                      dut.u_rd_agen.left_q == rq_len[rd_burst] - rd_beat &&
                                      dut.rd_id_q == rq_id[rd_burst])
                                   : rd_beat == 8'd0);
      h_arq_count: assert (dut.arq_count_q == rd_queued &&
                           dut.arq_tail_q == dut.arq_head_q + rd_queued[1:0]);
    end
  end

  for (genvar k = 0; k < 4; k++) begin : g_read_entry
    always_comb begin
      if (rst_ni) begin
        h_rb_entry:  assert (3'(k) >= dut.rb_count_q ||
                             (rb_beat[k] <= rq_len[rb_burst[k]] &&
                              dut.rb_id[dut.rb_head_q+2'(k)] == rq_id[rb_burst[k]] &&
                              dut.rb_last[dut.rb_head_q+2'(k)] ==
                                  (rb_beat[k] == rq_len[rb_burst[k]])));
        h_arq_entry: assert (3'(k) >= rd_queued ||
                             (dut.arq_id[dut.arq_head_q+2'(k)] == rq_id[rd_base+3'(k)] &&
                              dut.arq_len[dut.arq_head_q+2'(k)] == rq_len[rd_base+3'(k)]));
      end
    end
  end

  // ---------------------------------------------------------------- read reach
  // Wrapped as on the write side.
  logic arq_wrapped_q;
  logic rb_wrapped_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      arq_wrapped_q <= 1'b0;
      rb_wrapped_q  <= 1'b0;
    end else begin
      if (dut.rd_load && dut.arq_head_q == 2'd3) arq_wrapped_q <= 1'b1;
      if (r_hs && dut.rb_head_q == 2'd3) rb_wrapped_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_r_outst: cover (dut.rd_outst_q == 3'd4 && arq_wrapped_q);
      c_r_full:  cover (dut.rb_count_q == 3'd4 && rb_wrapped_q && !rready);
    end
  end

endmodule
