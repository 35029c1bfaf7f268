// ============================================================================
// crw_axs.v : AXI4 slave and DMA lane
// ============================================================================

module crw_axs (
    clk,
    rst_ni,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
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
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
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
    dma_rdata,
    dma_rue
);

  `include "crw_geometry.vh"
  `include "crw_axi.vh"

  parameter integer AXI_ID_W = 4;

  // verilog_format: off
  input  wire                       clk;
  input  wire                       rst_ni;

  // ---------------------------------------------------------------- write address
  input  wire [AXI_ID_W-1:0]        s_axi_awid;
  input  wire [CRW_AXI_AW-1:0]      s_axi_awaddr;
  input  wire [CRW_AXI_LEN_W-1:0]   s_axi_awlen;
  input  wire [CRW_AXI_SIZE_W-1:0]  s_axi_awsize;
  input  wire [CRW_AXI_BURST_W-1:0] s_axi_awburst;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                       s_axi_awlock;
  input  wire [CRW_AXI_CACHE_W-1:0] s_axi_awcache;
  input  wire [CRW_AXI_PROT_W-1:0]  s_axi_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                       s_axi_awvalid;
  output wire                       s_axi_awready;

  // ---------------------------------------------------------------- write data
  input  wire [CRW_AXI_DW-1:0]      s_axi_wdata;
  input  wire [CRW_AXI_STRB_W-1:0]  s_axi_wstrb;
  // The beat count of the burst ends it, and lock, cache and protection
  // change nothing, so these inputs are watched by the checker alone.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                       s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                       s_axi_wvalid;
  output wire                       s_axi_wready;

  // ---------------------------------------------------------------- write response
  output wire [AXI_ID_W-1:0]        s_axi_bid;
  output wire [CRW_AXI_RESP_W-1:0]  s_axi_bresp;
  output wire                       s_axi_bvalid;
  input  wire                       s_axi_bready;

  // ---------------------------------------------------------------- read address
  input  wire [AXI_ID_W-1:0]        s_axi_arid;
  input  wire [CRW_AXI_AW-1:0]      s_axi_araddr;
  input  wire [CRW_AXI_LEN_W-1:0]   s_axi_arlen;
  input  wire [CRW_AXI_SIZE_W-1:0]  s_axi_arsize;
  input  wire [CRW_AXI_BURST_W-1:0] s_axi_arburst;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire                       s_axi_arlock;
  input  wire [CRW_AXI_CACHE_W-1:0] s_axi_arcache;
  input  wire [CRW_AXI_PROT_W-1:0]  s_axi_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                       s_axi_arvalid;
  output wire                       s_axi_arready;

  // ---------------------------------------------------------------- read data
  output wire [AXI_ID_W-1:0]        s_axi_rid;
  output wire [CRW_AXI_DW-1:0]      s_axi_rdata;
  output wire [CRW_AXI_RESP_W-1:0]  s_axi_rresp;
  output wire                       s_axi_rlast;
  output wire                       s_axi_rvalid;
  input  wire                       s_axi_rready;

  // ---------------------------------------------------------------- DMA lane
  output wire [CRW_DW_WORDS-1:0]    dma_valid;
  output wire                       dma_we;
  output wire [CRW_DWADDR_W-1:0]    dma_dwaddr;
  output wire [2*CRW_XLEN-1:0]      dma_wdata;
  output wire [CRW_DW_BYTES-1:0]    dma_wstrb;
  input  wire [CRW_DW_WORDS-1:0]    dma_gnt;
  input  wire [CRW_DW_WORDS-1:0]    dma_poison;
  input  wire [CRW_DW_WORDS-1:0]    dma_rvalid;
  input  wire [2*CRW_XLEN-1:0]      dma_rdata;
  input  wire [CRW_DW_WORDS-1:0]    dma_rue;
  // verilog_format: on


  localparam integer IDW = AXI_ID_W;
  localparam integer DW = CRW_DWADDR_W;
  localparam integer AW = CRW_AXI_AW;
  localparam integer LW = CRW_AXI_LEN_W;
  localparam integer BEAT_W = CRW_AXI_DW;
  localparam integer HALF_W = CRW_XLEN;
  localparam integer QUEUE = 4;
  localparam integer RD_OUTST = CRW_AXI_RD_OUTST;
  localparam integer WR_OUTST = 4;
  localparam integer RBUF_DEPTH = 4;
  localparam integer QUEUE_PTR_W = 2;
  localparam integer RBUF_PTR_W = 2;
  localparam integer COUNT_W = 3;

  localparam [COUNT_W-1:0] RD_LIMIT = RD_OUTST[COUNT_W-1:0];
  localparam [COUNT_W-1:0] WR_LIMIT = WR_OUTST[COUNT_W-1:0];
  localparam [COUNT_W-1:0] RBUF_FULL = RBUF_DEPTH[COUNT_W-1:0];

  integer i;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  reg arready_q;
  reg awready_q;
  reg wready_q;
  wire rvalid;
  wire bvalid;
  wire r_last;

  wire ar_hs = s_axi_arvalid & arready_q;
  wire aw_hs = s_axi_awvalid & awready_q;
  wire w_hs = s_axi_wvalid & wready_q;
  wire r_hs = rvalid & s_axi_rready;
  wire b_hs = bvalid & s_axi_bready;

  // ==========================================================================
  // Read address queue
  // ==========================================================================

  reg [IDW-1:0] arq_id[0:QUEUE-1];
  reg [AW-1:0] arq_addr[0:QUEUE-1];
  reg [LW-1:0] arq_len[0:QUEUE-1];
  reg [CRW_AXI_SIZE_W-1:0] arq_size[0:QUEUE-1];
  reg [CRW_AXI_BURST_W-1:0] arq_burst[0:QUEUE-1];
  reg [QUEUE_PTR_W-1:0] arq_head_q;
  reg [QUEUE_PTR_W-1:0] arq_tail_q;
  reg [COUNT_W-1:0] arq_count_q;
  reg [COUNT_W-1:0] rd_outst_q;

  wire rd_busy;
  wire rd_load = ~rd_busy & (arq_count_q != 3'd0);
  wire [COUNT_W-1:0] rd_outst_d = rd_outst_q + {2'b00, ar_hs} - {2'b00, r_hs & r_last};

  // Bursts are counted from acceptance to their last R beat, and the queue
  // only ever holds a subset of them, so the count alone guards it.
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (i = 0; i < QUEUE; i = i + 1) begin
        arq_id[i]    <= {IDW{1'b0}};
        arq_addr[i]  <= {AW{1'b0}};
        arq_len[i]   <= {LW{1'b0}};
        arq_size[i]  <= 3'd0;
        arq_burst[i] <= 2'd0;
      end
      arq_head_q  <= 2'd0;
      arq_tail_q  <= 2'd0;
      arq_count_q <= 3'd0;
      rd_outst_q  <= 3'd0;
      arready_q   <= 1'b1;
    end else begin
      if (ar_hs) begin
        arq_id[arq_tail_q]    <= s_axi_arid;
        arq_addr[arq_tail_q]  <= s_axi_araddr;
        arq_len[arq_tail_q]   <= s_axi_arlen;
        arq_size[arq_tail_q]  <= s_axi_arsize;
        arq_burst[arq_tail_q] <= s_axi_arburst;
        arq_tail_q            <= arq_tail_q + 2'd1;
      end
      if (rd_load) begin
        arq_head_q <= arq_head_q + 2'd1;
      end
      arq_count_q <= arq_count_q + {2'b00, ar_hs} - {2'b00, rd_load};
      rd_outst_q  <= rd_outst_d;
      arready_q   <= rd_outst_d < RD_LIMIT;
    end
  end

  // ==========================================================================
  // Read engine
  // ==========================================================================

  reg  [           IDW-1:0] rd_id_q;
  wire [            DW-1:0] rd_dwaddr;
  wire [  CRW_DW_BYTES-1:0] rd_lanes;
  wire [CRW_AXI_RESP_W-1:0] rd_resp;
  wire                      rd_last;
  wire                      rd_pick;
  wire                      rd_skip;
  wire                      rd_step = rd_pick | rd_skip;

  crw_axs_agen u_rd_agen (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .load       (rd_load),
      .load_addr  (arq_addr[arq_head_q]),
      .load_len   (arq_len[arq_head_q]),
      .load_size  (arq_size[arq_head_q]),
      .load_burst (arq_burst[arq_head_q]),
      .step       (rd_step),
      .busy       (rd_busy),
      .beat_dwaddr(rd_dwaddr),
      .beat_lanes (rd_lanes),
      .beat_resp  (rd_resp),
      .beat_last  (rd_last)
  );

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_id_q <= {IDW{1'b0}};
    end else if (rd_load) begin
      rd_id_q <= arq_id[arq_head_q];
    end
  end

  // ==========================================================================
  // Write address queue
  // ==========================================================================

  reg  [            IDW-1:0] awq_id                                                   [0:QUEUE-1];
  reg  [             AW-1:0] awq_addr                                                 [0:QUEUE-1];
  reg  [             LW-1:0] awq_len                                                  [0:QUEUE-1];
  reg  [ CRW_AXI_SIZE_W-1:0] awq_size                                                 [0:QUEUE-1];
  reg  [CRW_AXI_BURST_W-1:0] awq_burst                                                [0:QUEUE-1];
  reg  [    QUEUE_PTR_W-1:0] awq_head_q;
  reg  [    QUEUE_PTR_W-1:0] awq_tail_q;
  reg  [        COUNT_W-1:0] awq_count_q;
  reg  [        COUNT_W-1:0] wr_outst_q;

  wire                       wr_busy;
  wire                       wr_load = ~wr_busy & (awq_count_q != 3'd0);
  wire [        COUNT_W-1:0] wr_outst_d = wr_outst_q + {2'b00, aw_hs} - {2'b00, b_hs};

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (i = 0; i < QUEUE; i = i + 1) begin
        awq_id[i]    <= {IDW{1'b0}};
        awq_addr[i]  <= {AW{1'b0}};
        awq_len[i]   <= {LW{1'b0}};
        awq_size[i]  <= 3'd0;
        awq_burst[i] <= 2'd0;
      end
      awq_head_q  <= 2'd0;
      awq_tail_q  <= 2'd0;
      awq_count_q <= 3'd0;
      wr_outst_q  <= 3'd0;
      awready_q   <= 1'b1;
    end else begin
      if (aw_hs) begin
        awq_id[awq_tail_q]    <= s_axi_awid;
        awq_addr[awq_tail_q]  <= s_axi_awaddr;
        awq_len[awq_tail_q]   <= s_axi_awlen;
        awq_size[awq_tail_q]  <= s_axi_awsize;
        awq_burst[awq_tail_q] <= s_axi_awburst;
        awq_tail_q            <= awq_tail_q + 2'd1;
      end
      if (wr_load) begin
        awq_head_q <= awq_head_q + 2'd1;
      end
      awq_count_q <= awq_count_q + {2'b00, aw_hs} - {2'b00, wr_load};
      wr_outst_q  <= wr_outst_d;
      awready_q   <= wr_outst_d < WR_LIMIT;
    end
  end

  // ==========================================================================
  // Write engine
  // ==========================================================================

  reg  [           IDW-1:0] wr_id_q;
  reg                       wr_decerr_q;
  wire [            DW-1:0] wr_dwaddr;
  wire [  CRW_DW_BYTES-1:0] wr_lanes;
  wire [CRW_AXI_RESP_W-1:0] wr_resp;
  wire                      wr_last;

  crw_axs_agen u_wr_agen (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .load       (wr_load),
      .load_addr  (awq_addr[awq_head_q]),
      .load_len   (awq_len[awq_head_q]),
      .load_size  (awq_size[awq_head_q]),
      .load_burst (awq_burst[awq_head_q]),
      .step       (w_hs),
      .busy       (wr_busy),
      .beat_dwaddr(wr_dwaddr),
      .beat_lanes (wr_lanes),
      .beat_resp  (wr_resp),
      .beat_last  (wr_last)
  );

  // ---------------------------------------------------------------- beat decode
  // Strobes outside the lanes of the beat are dropped, and a beat that is
  // refused or has no strobe left presents no half.
  wire [CRW_DW_BYTES-1:0] wr_strb = s_axi_wstrb & wr_lanes;
  wire wr_access = (wr_resp == CRW_AXI_OKAY) & |wr_strb;
  wire [CRW_DW_WORDS-1:0] wr_halves = {2{wr_access}} & {|wr_strb[7:4], |wr_strb[3:0]};
  wire wr_decerr = wr_decerr_q | (wr_resp == CRW_AXI_DECERR);
  wire [CRW_AXI_RESP_W-1:0]                wr_bresp = (wr_resp == CRW_AXI_SLVERR) ? CRW_AXI_SLVERR :
                                       wr_decerr ? CRW_AXI_DECERR : CRW_AXI_OKAY;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_id_q     <= {IDW{1'b0}};
      wr_decerr_q <= 1'b0;
    end else if (wr_load) begin
      wr_id_q     <= awq_id[awq_head_q];
      wr_decerr_q <= 1'b0;
    end else if (w_hs) begin
      wr_decerr_q <= wr_decerr;
    end
  end

  // ==========================================================================
  // Write beat buffer
  // ==========================================================================

  reg  [          DW-1:0] wb_dwaddr                                               [0:1];
  reg  [      BEAT_W-1:0] wb_data                                                 [0:1];
  reg  [CRW_DW_BYTES-1:0] wb_strb                                                 [0:1];
  reg  [CRW_DW_WORDS-1:0] wb_halves                                               [0:1];
  reg  [             1:0] wb_last;
  reg                     wb_head_q;
  reg                     wb_tail_q;
  reg  [             1:0] wb_count_q;

  reg  [CRW_DW_WORDS-1:0] lane_valid_q;
  reg                     lane_we_q;
  wire                    wr_pick;

  wire                    wb_ready = wb_count_q != 2'd0;
  wire                    wb_access = |wb_halves[wb_head_q];
  wire                    lane_write = lane_we_q & |lane_valid_q;

  // A beat without access retires only once the lane holds no write, so the
  // beats of a burst retire in order and B never runs ahead of a grant.
  wire                    wb_skip = wb_ready & ~wb_access & ~lane_write;
  wire                    wb_pop = wr_pick | wb_skip;
  wire [             1:0] wb_count_d = wb_count_q + {1'b0, w_hs} - {1'b0, wb_pop};
  wire                    wr_busy_d = wr_load | (wr_busy & ~(w_hs & wr_last));

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (i = 0; i < 2; i = i + 1) begin
        wb_dwaddr[i] <= {DW{1'b0}};
        wb_data[i]   <= {BEAT_W{1'b0}};
        wb_strb[i]   <= {CRW_DW_BYTES{1'b0}};
        wb_halves[i] <= 2'b00;
      end
      wb_last    <= 2'b00;
      wb_head_q  <= 1'b0;
      wb_tail_q  <= 1'b0;
      wb_count_q <= 2'd0;
      wready_q   <= 1'b0;
    end else begin
      if (w_hs) begin
        wb_dwaddr[wb_tail_q] <= wr_dwaddr;
        wb_data[wb_tail_q]   <= s_axi_wdata;
        wb_strb[wb_tail_q]   <= wr_strb;
        wb_halves[wb_tail_q] <= wr_halves;
        wb_last[wb_tail_q]   <= wr_last;
        wb_tail_q            <= ~wb_tail_q;
      end
      if (wb_pop) begin
        wb_head_q <= ~wb_head_q;
      end
      wb_count_q <= wb_count_d;
      wready_q   <= wr_busy_d & (wb_count_d != 2'd2);
    end
  end

  // ==========================================================================
  // DMA lane
  // ==========================================================================

  reg  [          DW-1:0] lane_dwaddr_q;
  reg  [      BEAT_W-1:0] lane_wdata_q;
  reg  [CRW_DW_BYTES-1:0] lane_wstrb_q;
  reg  [  RBUF_PTR_W-1:0] lane_slot_q;
  reg                     lane_last_q;
  reg                     turn_read_q;

  reg  [  RBUF_PTR_W-1:0] rb_tail_q;
  reg  [     COUNT_W-1:0] rb_count_q;

  wire [CRW_DW_WORDS-1:0] lane_left = lane_valid_q & ~dma_gnt;
  wire                    lane_free = ~|lane_left;
  wire                    lane_done_write = lane_write & lane_free;

  // ---------------------------------------------------------------- engine select
  // A read beat needs a read-buffer slot for its data before it is issued. The
  // slot freed by an R handshake in this cycle counts, so four slots keep the
  // lane busy at one beat per cycle.
  wire                    rbuf_room = (rb_count_q != RBUF_FULL) | r_hs;
  wire [CRW_DW_WORDS-1:0] rd_halves = {|rd_lanes[7:4], |rd_lanes[3:0]};
  wire                    rd_okay = rd_busy & (rd_resp == CRW_AXI_OKAY);
  wire                    rd_ready = rd_okay & rbuf_room;
  wire                    wr_ready = wb_ready & wb_access;

  assign rd_skip = rd_busy & (rd_resp != CRW_AXI_OKAY) & rbuf_room;
  assign rd_pick = lane_free & rd_ready & (~wr_ready | turn_read_q);
  assign wr_pick = lane_free & wr_ready & (~rd_ready | ~turn_read_q);

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q  <= 2'b00;
      lane_we_q     <= 1'b0;
      lane_dwaddr_q <= {DW{1'b0}};
      lane_wdata_q  <= {BEAT_W{1'b0}};
      lane_wstrb_q  <= {CRW_DW_BYTES{1'b0}};
      lane_slot_q   <= 2'd0;
      lane_last_q   <= 1'b0;
      turn_read_q   <= 1'b0;
    end else if (rd_pick) begin
      lane_valid_q  <= rd_halves;
      lane_we_q     <= 1'b0;
      lane_dwaddr_q <= rd_dwaddr;
      lane_wdata_q  <= {BEAT_W{1'b0}};
      lane_wstrb_q  <= {CRW_DW_BYTES{1'b0}};
      lane_slot_q   <= rb_tail_q;
      lane_last_q   <= rd_last;
      turn_read_q   <= 1'b0;
    end else if (wr_pick) begin
      lane_valid_q  <= wb_halves[wb_head_q];
      lane_we_q     <= 1'b1;
      lane_dwaddr_q <= wb_dwaddr[wb_head_q];
      lane_wdata_q  <= wb_data[wb_head_q];
      lane_wstrb_q  <= wb_strb[wb_head_q];
      lane_last_q   <= wb_last[wb_head_q];
      turn_read_q   <= 1'b1;
    end else begin
      lane_valid_q <= lane_left;
    end
  end

  assign dma_valid  = lane_valid_q;
  assign dma_we     = lane_we_q;
  assign dma_dwaddr = lane_dwaddr_q;
  assign dma_wdata  = lane_wdata_q;
  assign dma_wstrb  = lane_wstrb_q;

  // ==========================================================================
  // Read data return
  // ==========================================================================

  reg [CRW_DW_WORDS-1:0] ret1_halves_q;
  reg [  RBUF_PTR_W-1:0] ret1_slot_q;
  reg [CRW_DW_WORDS-1:0] ret2_halves_q;
  reg [  RBUF_PTR_W-1:0] ret2_slot_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ret1_halves_q <= 2'b00;
      ret1_slot_q   <= 2'd0;
      ret2_halves_q <= 2'b00;
      ret2_slot_q   <= 2'd0;
    end else begin
      ret1_halves_q <= lane_valid_q & dma_gnt & {2{~lane_we_q}};
      ret1_slot_q   <= lane_slot_q;
      ret2_halves_q <= ret1_halves_q;
      ret2_slot_q   <= ret1_slot_q;
    end
  end

  wire [  CRW_DW_WORDS-1:0] ret_fill = ret2_halves_q & dma_rvalid;
  wire                      ret_ue = |(ret_fill & dma_rue);

  // ==========================================================================
  // Read buffer
  // ==========================================================================

  reg  [        BEAT_W-1:0] rb_data                               [0:RBUF_DEPTH-1];
  reg  [           IDW-1:0] rb_id                                 [0:RBUF_DEPTH-1];
  reg  [CRW_AXI_RESP_W-1:0] rb_resp                               [0:RBUF_DEPTH-1];
  reg  [  CRW_DW_WORDS-1:0] rb_pend                               [0:RBUF_DEPTH-1];
  reg  [    RBUF_DEPTH-1:0] rb_ue;
  reg  [    RBUF_DEPTH-1:0] rb_last;
  reg  [    RBUF_PTR_W-1:0] rb_head_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (i = 0; i < RBUF_DEPTH; i = i + 1) begin
        rb_data[i] <= {BEAT_W{1'b0}};
        rb_id[i]   <= {IDW{1'b0}};
        rb_resp[i] <= 2'b00;
        rb_pend[i] <= 2'b00;
      end
      rb_ue      <= {RBUF_DEPTH{1'b0}};
      rb_last    <= {RBUF_DEPTH{1'b0}};
      rb_head_q  <= 2'd0;
      rb_tail_q  <= 2'd0;
      rb_count_q <= 3'd0;
    end else begin
      if (rd_step) begin
        rb_data[rb_tail_q] <= {BEAT_W{1'b0}};
        rb_id[rb_tail_q]   <= rd_id_q;
        rb_resp[rb_tail_q] <= rd_resp;
        rb_pend[rb_tail_q] <= {2{rd_pick}} & rd_halves;
        rb_ue[rb_tail_q]   <= 1'b0;
        rb_last[rb_tail_q] <= rd_last;
        rb_tail_q          <= rb_tail_q + 2'd1;
      end

      // A half with a UE clears the whole beat and turns it into SLVERR. A
      // half of that beat returned later is dropped.
      if (ret_ue | (rb_ue[ret2_slot_q] & |ret_fill)) begin
        rb_data[ret2_slot_q] <= {BEAT_W{1'b0}};
        rb_resp[ret2_slot_q] <= CRW_AXI_SLVERR;
        rb_ue[ret2_slot_q]   <= 1'b1;
      end else begin
        if (ret_fill[0]) rb_data[ret2_slot_q][0+:HALF_W] <= dma_rdata[0+:HALF_W];
        if (ret_fill[1]) rb_data[ret2_slot_q][HALF_W+:HALF_W] <= dma_rdata[HALF_W+:HALF_W];
      end
      if (ret_fill[0]) rb_pend[ret2_slot_q][0] <= 1'b0;
      if (ret_fill[1]) rb_pend[ret2_slot_q][1] <= 1'b0;
      if (r_hs) begin
        rb_head_q <= rb_head_q + 2'd1;
      end
      rb_count_q <= rb_count_q + {2'b00, rd_step} - {2'b00, r_hs};
    end
  end

  assign rvalid       = (rb_count_q != 3'd0) & ~|rb_pend[rb_head_q];
  assign r_last       = rb_last[rb_head_q];
  assign s_axi_rvalid = rvalid;
  assign s_axi_rid    = rb_id[rb_head_q];
  assign s_axi_rdata  = rb_data[rb_head_q];
  assign s_axi_rresp  = rb_resp[rb_head_q];
  assign s_axi_rlast  = r_last;

  // ==========================================================================
  // Write responses
  // ==========================================================================

  reg [IDW-1:0] bq_id[0:QUEUE-1];
  reg [CRW_AXI_RESP_W-1:0] bq_resp[0:QUEUE-1];
  reg [QUEUE-1:0] bq_done;
  reg [QUEUE_PTR_W-1:0] bq_head_q;
  reg [QUEUE_PTR_W-1:0] bq_mark_q;
  reg [QUEUE_PTR_W-1:0] bq_tail_q;

  wire bq_push = w_hs & wr_last;
  wire bq_mark = (lane_done_write & lane_last_q) | (wb_skip & wb_last[wb_head_q]);

  // ---------------------------------------------------------------- poisoned halves
  // The beats of a burst may be granted before its last W beat is taken, so
  // poison is gathered for the burst on the lane and applied when it is marked.
  reg lane_poison_q;
  wire poison_now = lane_we_q & |(lane_valid_q & dma_gnt & dma_poison);
  wire burst_poison = lane_poison_q | poison_now;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_poison_q <= 1'b0;
    end else begin
      lane_poison_q <= burst_poison & ~bq_mark;
    end
  end

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (i = 0; i < QUEUE; i = i + 1) begin
        bq_id[i]   <= {IDW{1'b0}};
        bq_resp[i] <= 2'b00;
      end
      bq_done   <= {QUEUE{1'b0}};
      bq_head_q <= 2'd0;
      bq_mark_q <= 2'd0;
      bq_tail_q <= 2'd0;
    end else begin
      if (bq_push) begin
        bq_id[bq_tail_q]   <= wr_id_q;
        bq_resp[bq_tail_q] <= wr_bresp;
        bq_tail_q          <= bq_tail_q + 2'd1;
      end
      if (bq_mark) begin
        bq_done[bq_mark_q] <= 1'b1;
        bq_mark_q          <= bq_mark_q + 2'd1;
        if (burst_poison) bq_resp[bq_mark_q] <= CRW_AXI_SLVERR;
      end
      if (b_hs) begin
        bq_done[bq_head_q] <= 1'b0;
        bq_head_q          <= bq_head_q + 2'd1;
      end
    end
  end

  assign bvalid        = bq_done[bq_head_q];
  assign s_axi_bvalid  = bvalid;
  assign s_axi_bid     = bq_id[bq_head_q];
  assign s_axi_bresp   = bq_resp[bq_head_q];

  assign s_axi_arready = arready_q;
  assign s_axi_awready = awready_q;
  assign s_axi_wready  = wready_q;

endmodule
