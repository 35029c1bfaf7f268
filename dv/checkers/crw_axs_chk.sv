// ============================================================================
// crw_axs_chk.sv : AXI slave and DMA lane assertions
// ============================================================================

module crw_axs_chk #(
    parameter integer AXI_ID_W = 4
) (
    clk,
    rst_ni,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    dma_valid,
    dma_we,
    dma_dwaddr,
    dma_wdata,
    dma_wstrb,
    dma_gnt,
    dma_poison,
    dma_rvalid,
    dma_rue,
    rb_count_q,
    rb_head_q,
    rb_tail_q,
    rd_step,
    rd_pick,
    arq_head_q,
    arq_tail_q,
    arq_count_q,
    rd_load,
    rd_outst_q,
    awq_head_q,
    awq_tail_q,
    awq_count_q,
    wr_load,
    wr_outst_q,
    wb_head_q,
    wb_tail_q,
    wb_count_q,
    wb_pop,
    bq_head_q,
    bq_mark_q,
    bq_tail_q,
    bq_done,
    bq_push,
    bq_mark
);

  `include "crw_geometry.vh"
  `include "crw_axi.vh"

  localparam integer IDW        = AXI_ID_W;
  localparam integer RBUF_DEPTH = 4;
  localparam integer WR_OUTST   = 4;

  input logic                          clk;
  input logic                          rst_ni;
  input logic [IDW-1:0]                s_axi_awid;
  input logic [CRW_AXI_AW-1:0]         s_axi_awaddr;
  input logic [CRW_AXI_LEN_W-1:0]      s_axi_awlen;
  input logic [2:0]                    s_axi_awsize;
  input logic [1:0]                    s_axi_awburst;
  input logic                          s_axi_awvalid;
  input logic                          s_axi_awready;
  input logic [CRW_AXI_DW-1:0]         s_axi_wdata;
  input logic [CRW_AXI_STRB_W-1:0]     s_axi_wstrb;
  input logic                          s_axi_wlast;
  input logic                          s_axi_wvalid;
  input logic                          s_axi_wready;
  input logic [IDW-1:0]                s_axi_bid;
  input logic [1:0]                    s_axi_bresp;
  input logic                          s_axi_bvalid;
  input logic                          s_axi_bready;
  input logic [IDW-1:0]                s_axi_arid;
  input logic [CRW_AXI_AW-1:0]         s_axi_araddr;
  input logic [CRW_AXI_LEN_W-1:0]      s_axi_arlen;
  input logic [2:0]                    s_axi_arsize;
  input logic [1:0]                    s_axi_arburst;
  input logic                          s_axi_arvalid;
  input logic                          s_axi_arready;
  input logic [IDW-1:0]                s_axi_rid;
  input logic [CRW_AXI_DW-1:0]         s_axi_rdata;
  input logic [1:0]                    s_axi_rresp;
  input logic                          s_axi_rlast;
  input logic                          s_axi_rvalid;
  input logic                          s_axi_rready;
  input logic [1:0]                    dma_valid;
  input logic                          dma_we;
  input logic [CRW_DWADDR_W-1:0]       dma_dwaddr;
  input logic [2*CRW_XLEN-1:0]         dma_wdata;
  input logic [CRW_DW_BYTES-1:0]       dma_wstrb;
  input logic [1:0]                    dma_gnt;
  input logic [1:0]                    dma_poison;
  input logic [1:0]                    dma_rvalid;
  input logic [1:0]                    dma_rue;
  input logic [2:0]                    rb_count_q;

  // ---------------------------------------------------------------- queues
  input logic [1:0]                    rb_head_q;
  input logic [1:0]                    rb_tail_q;
  input logic                          rd_step;
  input logic                          rd_pick;
  input logic [1:0]                    arq_head_q;
  input logic [1:0]                    arq_tail_q;
  input logic [2:0]                    arq_count_q;
  input logic                          rd_load;
  input logic [2:0]                    rd_outst_q;
  input logic [1:0]                    awq_head_q;
  input logic [1:0]                    awq_tail_q;
  input logic [2:0]                    awq_count_q;
  input logic                          wr_load;
  input logic [2:0]                    wr_outst_q;
  input logic                          wb_head_q;
  input logic                          wb_tail_q;
  input logic [1:0]                    wb_count_q;
  input logic                          wb_pop;
  input logic [1:0]                    bq_head_q;
  input logic [1:0]                    bq_mark_q;
  input logic [1:0]                    bq_tail_q;
  input logic [3:0]                    bq_done;
  input logic                          bq_push;
  input logic                          bq_mark;

  `include "crw_chk_reset.svh"

  // The reset disables the properties and also clears the order queues, which
  // the linter reports as a mixed use of one net.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst_ni !== 1'b1 || !reset_seen);

  wire ar_hs = s_axi_arvalid && s_axi_arready;
  wire aw_hs = s_axi_awvalid && s_axi_awready;
  wire w_hs  = s_axi_wvalid && s_axi_wready;
  wire r_hs  = s_axi_rvalid && s_axi_rready;
  wire b_hs  = s_axi_bvalid && s_axi_bready;

  // ==========================================================================
  // Channel handshakes
  // ==========================================================================

  // ---------------------------------------------------------------- master side
  // The master may drop a request when the port is reset, which the unit
  // sees before its own reset, so only the payload of a held request is checked.
  m_ar_hold : assert property (s_axi_arvalid && !s_axi_arready ##1 s_axi_arvalid
                               |-> $stable({s_axi_arid, s_axi_araddr, s_axi_arlen,
                                            s_axi_arsize, s_axi_arburst}));
  m_aw_hold : assert property (s_axi_awvalid && !s_axi_awready ##1 s_axi_awvalid
                               |-> $stable({s_axi_awid, s_axi_awaddr, s_axi_awlen,
                                            s_axi_awsize, s_axi_awburst}));
  m_w_hold  : assert property (s_axi_wvalid && !s_axi_wready ##1 s_axi_wvalid
                               |-> $stable({s_axi_wdata, s_axi_wstrb, s_axi_wlast}));

  // A request not taken stays until it is accepted or the port is reset. In
  // the top level this unit's reset follows the port reset by two cycles.
  m_ar_stays : assert property (@(posedge clk) disable iff (!reset_seen)
      reset_seen && rst_ni === 1'b1 && s_axi_arvalid && !s_axi_arready ##1 !s_axi_arvalid
      |-> ##[0:2] rst_ni !== 1'b1);
  m_aw_stays : assert property (@(posedge clk) disable iff (!reset_seen)
      reset_seen && rst_ni === 1'b1 && s_axi_awvalid && !s_axi_awready ##1 !s_axi_awvalid
      |-> ##[0:2] rst_ni !== 1'b1);
  m_w_stays  : assert property (@(posedge clk) disable iff (!reset_seen)
      reset_seen && rst_ni === 1'b1 && s_axi_wvalid && !s_axi_wready ##1 !s_axi_wvalid
      |-> ##[0:2] rst_ni !== 1'b1);

  // ---------------------------------------------------------------- slave side
  a_r_hold  : assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
                               && $stable({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}));
  a_b_hold  : assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid
                               && $stable({s_axi_bid, s_axi_bresp}));
  a_r_exok  : assert property (s_axi_rvalid |-> s_axi_rresp != CRW_AXI_EXOKAY);
  a_b_exok  : assert property (s_axi_bvalid |-> s_axi_bresp != CRW_AXI_EXOKAY);

  // ---------------------------------------------------------------- reset
  // The address channels are ready in reset so that the first request after
  // it is taken at once. The top level closes the ports while reset is low.
  a_reset : assert property (@(posedge clk) disable iff (!reset_seen)
      (!rst_ni ##1 !rst_ni) |-> !s_axi_wready
                  && !s_axi_rvalid && !s_axi_bvalid && dma_valid == 2'b00);

  // ==========================================================================
  // DMA lane
  // ==========================================================================

  wire [1:0] lane_left = dma_valid & ~dma_gnt;

  x_gnt_valid : assert property ((dma_gnt & ~dma_valid) == 2'b00);
  x_rvalid    : assert property (##2 dma_rvalid == $past(dma_valid & dma_gnt & {2{!dma_we}}, 2));

  a_lane_hold : assert property (lane_left != 2'b00 |=> dma_valid == $past(lane_left)
                                 && $stable({dma_we, dma_dwaddr}));
  a_lane_even : assert property (lane_left[0] |=> $stable({dma_wdata[31:0], dma_wstrb[3:0]}));
  a_lane_odd  : assert property (lane_left[1] |=> $stable({dma_wdata[63:32], dma_wstrb[7:4]}));
  a_strb_even : assert property (dma_valid[0] && dma_we |-> dma_wstrb[3:0] != 4'h0);
  a_strb_odd  : assert property (dma_valid[1] && dma_we |-> dma_wstrb[7:4] != 4'h0);

  // ==========================================================================
  // Read-buffer credits
  // ==========================================================================

  // R beats in the order the read engine steps through them, each marked
  // when it reads the banks, and the read beats on the lane with the halves
  // still to return and their UE flag. No more than the buffer depth of read
  // beats may be on the lane, in flight or buffered at once.
  typedef struct {
    logic [1:0] left;
    logic       ue;
  } lane_read_t;

  logic       beat_open;
  int         credits_used;
  logic       step_q[$];
  lane_read_t lane_q[$];
  logic       r_from_lane;

  wire  lane_start = dma_valid != 2'b00 && !beat_open;
  wire  read_start = lane_start && !dma_we;

  always_comb r_from_lane = step_q.size() != 0 && step_q[0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_open    <= 1'b0;
      credits_used <= 0;
      step_q.delete();
      lane_q.delete();
    end else if (reset_seen) begin
      beat_open    <= lane_left != 2'b00;
      credits_used <= credits_used + int'(read_start) - int'(r_hs && r_from_lane);

      if (dma_rvalid != 2'b00) begin
        int k;
        k = 0;
        while (k < lane_q.size() && lane_q[k].left == 2'b00) k++;
        if (k == lane_q.size()) begin
          $error("read data returned with no read beat on the lane");
        end else begin
          if ((dma_rvalid & ~lane_q[k].left) != 2'b00)
            $error("half returned twice or not read, rvalid %b", dma_rvalid);
          lane_q[k].ue   = lane_q[k].ue | |(dma_rvalid & dma_rue);
          lane_q[k].left = lane_q[k].left & ~dma_rvalid;
        end
      end

      if (r_hs && step_q.size() != 0) begin
        if (step_q[0]) begin
          if (lane_q.size() == 0 || lane_q[0].left != 2'b00) begin
            $error("R beat before its read data returned");
          end else begin
            a_r_ue : assert (lane_q[0].ue
                             ? (s_axi_rresp == CRW_AXI_SLVERR && s_axi_rdata == '0)
                             : s_axi_rresp == CRW_AXI_OKAY)
            else $error("R beat of a lane read with UE %0d answered %0d with data %h",
                        lane_q[0].ue, s_axi_rresp, s_axi_rdata);
            void'(lane_q.pop_front());
          end
        end else begin
          a_r_refused : assert (s_axi_rresp != CRW_AXI_OKAY && s_axi_rdata == '0)
          else $error("R beat that read no bank answered %0d with data %h", s_axi_rresp,
                      s_axi_rdata);
        end
        void'(step_q.pop_front());
      end

      if (rd_step) step_q.push_back(rd_pick);
      if (read_start) lane_q.push_back('{dma_valid, 1'b0});
    end
  end

  a_credit     : assert property (credits_used + int'(read_start) <= RBUF_DEPTH);
  a_credit_neg : assert property (credits_used >= 0);
  a_rbuf_count : assert property (rb_count_q <= 3'(RBUF_DEPTH));

  // ==========================================================================
  // Queues
  // ==========================================================================

  // ---------------------------------------------------------------- address queues
  a_arq_count : assert property (arq_count_q <= 3'd4 && arq_tail_q - arq_head_q == arq_count_q[1:0]);
  a_arq_push  : assert property (ar_hs |-> arq_count_q != 3'd4 || rd_load);
  a_arq_pop   : assert property (rd_load |-> arq_count_q != 3'd0);
  a_rd_outst  : assert property (rd_outst_q <= 3'(CRW_AXI_RD_OUTST) && arq_count_q <= rd_outst_q);
  a_awq_count : assert property (awq_count_q <= 3'd4 && awq_tail_q - awq_head_q == awq_count_q[1:0]);
  a_awq_push  : assert property (aw_hs |-> awq_count_q != 3'd4 || wr_load);
  a_awq_pop   : assert property (wr_load |-> awq_count_q != 3'd0);
  a_wr_outst  : assert property (wr_outst_q <= 3'(WR_OUTST) && awq_count_q <= wr_outst_q);

  // ---------------------------------------------------------------- write beat buffer
  a_wbuf_count : assert property (wb_count_q <= 2'd2 && (wb_tail_q ^ wb_head_q) == wb_count_q[0]);
  a_wbuf_push  : assert property (w_hs |-> wb_count_q != 2'd2);
  a_wbuf_pop   : assert property (wb_pop |-> wb_count_q != 2'd0);

  // ---------------------------------------------------------------- read buffer
  a_rbuf_ptrs  : assert property (rb_tail_q - rb_head_q == rb_count_q[1:0]);
  a_rbuf_push  : assert property (rd_step |-> rb_count_q != 3'(RBUF_DEPTH) || r_hs);
  a_rbuf_pop   : assert property (s_axi_rvalid |-> rb_count_q != 3'd0);

  // ---------------------------------------------------------------- poisoned writes
  // Poison gathered over the lane writes of each burst, in the order the
  // bursts are marked done, which is the order of B.
  logic poison_acc;
  logic poison_q[$];

  logic poison_head;

  wire  poison_now = dma_we && (dma_valid & dma_gnt & dma_poison) != 2'b00;

  always_comb poison_head = poison_q.size() != 0 && poison_q[0];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_acc <= 1'b0;
      poison_q.delete();
    end else if (reset_seen) begin
      if (b_hs && poison_q.size() != 0) begin
        a_b_poison : assert (!poison_q[0] || s_axi_bresp == CRW_AXI_SLVERR)
        else $error("B of a burst with a poisoned write answered %0d", s_axi_bresp);
        void'(poison_q.pop_front());
      end
      if (bq_mark) begin
        poison_q.push_back(poison_acc || poison_now);
        poison_acc <= 1'b0;
      end else begin
        poison_acc <= poison_acc || poison_now;
      end
    end
  end

  // ---------------------------------------------------------------- write responses
  // A slot is done from the grant of its last beat until its B is taken.
  a_bq_mark   : assert property (bq_mark |-> !bq_done[bq_mark_q]);
  a_bq_push   : assert property (bq_push |-> !bq_done[bq_tail_q]);
  a_bq_valid  : assert property (s_axi_bvalid == bq_done[bq_head_q]);

  // ==========================================================================
  // Response order and counts
  // ==========================================================================

  typedef struct {
    logic [IDW-1:0]           id;
    logic [CRW_AXI_LEN_W-1:0] len;
  } burst_t;

  burst_t ar_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  int     r_beat;
  int     w_beat;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      r_beat <= 0;
      w_beat <= 0;
    end else begin
      if (r_hs) begin
        a_r_order : assert (ar_q.size() != 0 && s_axi_rid == ar_q[0].id)
        else $error("R beat with id %0h out of acceptance order", s_axi_rid);
        if (ar_q.size() != 0) begin
          a_r_last : assert (s_axi_rlast == (r_beat == int'(ar_q[0].len)))
          else $error("RLAST on beat %0d of a %0d-beat burst", r_beat, ar_q[0].len + 1);
          if (s_axi_rlast) begin
            void'(ar_q.pop_front());
            r_beat <= 0;
          end else begin
            r_beat <= r_beat + 1;
          end
        end
      end
      // WLAST is not checked, because the slave ends a burst by its length
      // and a master may drive it wrong.
      if (w_hs && aw_q.size() != 0) begin
        if (w_beat == int'(aw_q[0].len)) begin
          b_q.push_back(aw_q.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (b_hs) begin
        a_b_order : assert (b_q.size() != 0 && s_axi_bid == b_q[0].id)
        else $error("B with id %0h before its last W beat or out of order", s_axi_bid);
        if (b_q.size() != 0) void'(b_q.pop_front());
      end
      if (ar_hs) ar_q.push_back('{s_axi_arid, s_axi_arlen});
      if (aw_hs) aw_q.push_back('{s_axi_awid, s_axi_awlen});
      a_r_outst : assert (ar_q.size() <= CRW_AXI_RD_OUTST)
      else $error("%0d read bursts accepted", ar_q.size());
      a_w_outst : assert (aw_q.size() + b_q.size() <= WR_OUTST)
      else $error("%0d write bursts accepted", aw_q.size() + b_q.size());
    end
  end

  c_rready_low : cover property (s_axi_rvalid && !s_axi_rready && rb_count_q == 3'd4);
  c_both_halves_split : cover property (dma_valid == 2'b11 && dma_gnt == 2'b01);
  c_read_ue           : cover property (r_hs && s_axi_rresp == CRW_AXI_SLVERR && r_from_lane);
  c_write_poison      : cover property (b_hs && s_axi_bresp == CRW_AXI_SLVERR && poison_head);

endmodule

bind crw_axs crw_axs_chk #(.AXI_ID_W(AXI_ID_W)) u_crw_axs_chk (.*);
