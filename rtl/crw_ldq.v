// ============================================================================
// crw_ldq.v : Per-hart load queue
// ============================================================================

module crw_ldq (
    clk,
    rst_ni,
    ldq_valid,
    ldq_free_avail,
    ldq_free_idx,
    alloc_valid_is,
    alloc_tag_is,
    alloc_addr_is,
    alloc_priv_is,
    alloc_size_is,
    alloc_unsigned_is,
    alloc_two_is,
    alloc_tail_is,
    pass_valid_is,
    pass_idx_is,
    pass_need_is,
    pass_gnt_is,
    sel_retry,
    sel_ready,
    sel_idx,
    sel_tag,
    sel_addr,
    sel_priv,
    sel_size,
    sel_unsigned,
    sel_two,
    sel_need,
    sel_tail,
    bk_valid,
    bk_idx,
    bk_final,
    bk_fault,
    bk_fwd_wait,
    bk_fwd_wait_idx,
    bk_hazard,
    wb_free_valid,
    wb_free_idx,
    keep_we,
    keep_wdata,
    keep_ue_wdata,
    keep_data,
    keep_ue,
    stb_event,
    bar_block,
    sq_valid,
    sq_from
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  // ---------------------------------------------------------------- entry state
  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_WAIT = 3'd1;
  localparam [ST_W-1:0] ST_READY = 3'd2;
  localparam [ST_W-1:0] ST_RETRY = 3'd3;
  localparam [ST_W-1:0] ST_FLIGHT = 3'd4;

  // ---------------------------------------------------------------- wait source
  localparam integer WAIT_W = 2;
  localparam [WAIT_W-1:0] WAIT_STB = 2'd0;
  localparam [WAIT_W-1:0] WAIT_LOAD = 2'd1;
  localparam [WAIT_W-1:0] WAIT_BAR = 2'd2;

  localparam integer N = CRW_LDQ_DEPTH;
  localparam integer IW = CRW_LDQ_IDX_W;

  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_ni;

  // ---------------------------------------------------------------- occupancy
  output wire [N-1:0]              ldq_valid;
  output wire                      ldq_free_avail;
  output reg  [IW-1:0]             ldq_free_idx;

  // ---------------------------------------------------------------- allocation
  input  wire                      alloc_valid_is;
  input  wire [CRW_TAG_W-1:0]      alloc_tag_is;
  input  wire [CRW_XLEN-1:0]       alloc_addr_is;
  input  wire                      alloc_priv_is;
  input  wire [CRW_ACC_SIZE_W-1:0] alloc_size_is;
  input  wire                      alloc_unsigned_is;
  input  wire                      alloc_two_is;
  input  wire [CRW_STB_PTR_W-1:0]  alloc_tail_is;

  // ---------------------------------------------------------------- issue pass
  input  wire                      pass_valid_is;
  input  wire [IW-1:0]             pass_idx_is;
  input  wire [CRW_DW_WORDS-1:0]   pass_need_is;
  input  wire [CRW_DW_WORDS-1:0]   pass_gnt_is;

  // ---------------------------------------------------------------- slot candidate
  output wire                      sel_retry;
  output wire                      sel_ready;
  output wire [IW-1:0]             sel_idx;
  output wire [CRW_TAG_W-1:0]      sel_tag;
  output wire [CRW_XLEN-1:0]       sel_addr;
  output wire                      sel_priv;
  output wire [CRW_ACC_SIZE_W-1:0] sel_size;
  output wire                      sel_unsigned;
  output wire                      sel_two;
  output wire [CRW_DW_WORDS-1:0]   sel_need;
  output wire [CRW_STB_PTR_W-1:0]  sel_tail;

  // ---------------------------------------------------------------- bank stage
  input  wire                      bk_valid;
  input  wire [IW-1:0]             bk_idx;
  input  wire                      bk_final;
  input  wire                      bk_fault;
  input  wire                      bk_fwd_wait;
  input  wire [CRW_STB_IDX_W-1:0]  bk_fwd_wait_idx;
  output wire                      bk_hazard;

  // ---------------------------------------------------------------- writeback
  input  wire                      wb_free_valid;
  input  wire [IW-1:0]             wb_free_idx;
  input  wire [CRW_DW_WORDS-1:0]   keep_we;
  input  wire [2*CRW_XLEN-1:0]     keep_wdata;
  input  wire [CRW_DW_WORDS-1:0]   keep_ue_wdata;
  output wire [2*CRW_XLEN-1:0]     keep_data;
  output wire [CRW_DW_WORDS-1:0]   keep_ue;

  // ---------------------------------------------------------------- wake and squash
  input  wire [CRW_STB_DEPTH-1:0]  stb_event;
  input  wire [N-1:0]              bar_block;
  input  wire                      sq_valid;
  input  wire [CRW_TAG_W-1:0]      sq_from;
  // verilog_format: on

  // ==========================================================================
  // Entry storage
  // ==========================================================================

  reg     [          ST_W-1:0] state_q      [0:N-1];
  reg     [     CRW_TAG_W-1:0] tag_q        [0:N-1];
  reg     [      CRW_XLEN-1:0] addr_q       [0:N-1];
  reg                          priv_q       [0:N-1];
  reg     [CRW_ACC_SIZE_W-1:0] size_q       [0:N-1];
  reg                          uns_q        [0:N-1];
  reg                          two_q        [0:N-1];
  reg     [ CRW_STB_PTR_W-1:0] tail_q       [0:N-1];
  reg     [  CRW_DW_WORDS-1:0] need_q       [0:N-1];
  reg     [        WAIT_W-1:0] wkind_q      [0:N-1];
  reg     [            IW-1:0] widx_q       [0:N-1];
  // age_q[i][j] set: entry i is older than entry j
  reg     [             N-1:0] age_q        [0:N-1];

  reg     [             N-1:0] valid_vec;
  reg     [             N-1:0] retry_vec;
  reg     [             N-1:0] ready_vec;
  reg     [             N-1:0] unperf_vec;
  reg     [             N-1:0] wake_vec;
  reg     [             N-1:0] sq_vec;
  reg     [             N-1:0] older_vec;
  reg     [             N-1:0] oldest_ready;

  wire    [   CRW_WADDR_W-1:0] bk_w0;
  wire                         bk_two;
  wire                         bk_older_hit;
  reg     [            IW-1:0] bk_older_idx;
  wire                         bk_bar_hit;
  wire                         bk_done;
  wire    [        WAIT_W-1:0] bk_wait_kind;
  wire    [            IW-1:0] bk_wait_idx;
  wire                         bk_wake_now;

  integer                      i;
  integer                      j;

  // ==========================================================================
  // Per-entry status
  // ==========================================================================

  assign bk_w0  = addr_q[bk_idx][CRW_TCM_AW-1:2];
  assign bk_two = two_q[bk_idx];

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin : status
      reg [  CRW_TAG_W-1:0] sq_dist;
      reg [CRW_WADDR_W-1:0] w0;
      reg                   overlap;
      valid_vec[i] = (state_q[i] != ST_FREE);
      retry_vec[i] = (state_q[i] == ST_RETRY);
      ready_vec[i] = (state_q[i] == ST_READY);
      unperf_vec[i] = (state_q[i] == ST_WAIT) | (state_q[i] == ST_READY) | (state_q[i] == ST_RETRY);
      sq_dist = tag_q[i] - sq_from;
      sq_vec[i] = sq_valid & valid_vec[i] & ~sq_dist[CRW_TAG_W-1];

      // same-word order check against the load in BK
      w0 = addr_q[i][CRW_TCM_AW-1:2];
      overlap = (w0 == bk_w0) | (bk_two & (w0 == bk_w0 + 1'b1)) | (two_q[i] & (w0 + 1'b1 == bk_w0));
      older_vec[i] = unperf_vec[i] & age_q[i][bk_idx] & overlap;
    end
  end

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      case (wkind_q[i])
        WAIT_STB:  wake_vec[i] = stb_event[widx_q[i]];
        WAIT_LOAD: wake_vec[i] = ~unperf_vec[widx_q[i]];
        default:   wake_vec[i] = ~bar_block[i];
      endcase
    end
  end

  // A store-buffer change in the cycle the load starts waiting is caught here,
  // because the event may not repeat.
  assign bk_wake_now = (bk_wait_kind == WAIT_STB) & stb_event[bk_wait_idx];

  // ==========================================================================
  // Entry update
  // ==========================================================================

  genvar e;
  generate
    for (e = 0; e < N; e = e + 1) begin : g_entry
      localparam [IW-1:0] IDX = e;
      wire                    this_alloc = alloc_valid_is & (ldq_free_idx == IDX);
      wire                    this_pass = pass_valid_is & (pass_idx_is == IDX);
      wire                    this_bk = bk_valid & (bk_idx == IDX);
      wire                    this_free = wb_free_valid & (wb_free_idx == IDX);
      wire [CRW_DW_WORDS-1:0] left = pass_need_is & ~pass_gnt_is;

      always @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[e] <= ST_FREE;
          tag_q[e]   <= {CRW_TAG_W{1'b0}};
          addr_q[e]  <= {CRW_XLEN{1'b0}};
          priv_q[e]  <= 1'b0;
          size_q[e]  <= 2'd0;
          uns_q[e]   <= 1'b0;
          two_q[e]   <= 1'b0;
          tail_q[e]  <= {CRW_STB_PTR_W{1'b0}};
          need_q[e]  <= 2'b00;
          wkind_q[e] <= WAIT_STB;
          widx_q[e]  <= {IW{1'b0}};
          age_q[e]   <= {N{1'b0}};
        end else begin
          // fields
          if (this_alloc) begin
            tag_q[e]  <= alloc_tag_is;
            addr_q[e] <= alloc_addr_is;
            priv_q[e] <= alloc_priv_is;
            size_q[e] <= alloc_size_is;
            uns_q[e]  <= alloc_unsigned_is;
            two_q[e]  <= alloc_two_is;
            tail_q[e] <= alloc_tail_is;
          end

          // age row
          if (this_alloc) begin
            age_q[e] <= {N{1'b0}};
          end else if (alloc_valid_is) begin
            age_q[e][ldq_free_idx] <= valid_vec[e];
          end

          // state
          if (sq_vec[e]) begin
            state_q[e] <= ST_FREE;
          end else if (this_free) begin
            state_q[e] <= ST_FREE;
          end else if (this_bk && bk_done) begin
            state_q[e] <= ST_FLIGHT;
          end else if (this_bk && bk_hazard) begin
            state_q[e] <= bk_wake_now ? ST_READY : ST_WAIT;
            need_q[e]  <= {two_q[e], 1'b1};
            wkind_q[e] <= bk_wait_kind;
            widx_q[e]  <= bk_wait_idx;
          end else if (this_pass) begin
            state_q[e] <= (left == 2'b00) ? ST_FLIGHT : ST_RETRY;
            need_q[e]  <= left;
          end else if (state_q[e] == ST_WAIT && wake_vec[e]) begin
            state_q[e] <= ST_READY;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Free entry and slot candidate
  // ==========================================================================

  always @(*) begin
    ldq_free_idx = {IW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (!valid_vec[i]) ldq_free_idx = i[IW-1:0];
    end
  end

  assign ldq_valid      = valid_vec;
  assign ldq_free_avail = ~&valid_vec;

  // oldest ready entry by age matrix
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      oldest_ready[i] = ready_vec[i];
      for (j = 0; j < N; j = j + 1) begin
        if (ready_vec[j] && age_q[j][i]) oldest_ready[i] = 1'b0;
      end
    end
  end

  reg [IW-1:0] pick_idx;
  always @(*) begin
    pick_idx = {IW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (retry_vec[i] || (!(|retry_vec) && oldest_ready[i])) pick_idx = i[IW-1:0];
    end
  end

  assign sel_retry    = |retry_vec;
  assign sel_ready    = |ready_vec;
  assign sel_idx      = pick_idx;
  assign sel_tag      = tag_q[pick_idx];
  assign sel_addr     = addr_q[pick_idx];
  assign sel_priv     = priv_q[pick_idx];
  assign sel_size     = size_q[pick_idx];
  assign sel_unsigned = uns_q[pick_idx];
  assign sel_two      = two_q[pick_idx];
  assign sel_need     = need_q[pick_idx];
  assign sel_tail     = tail_q[pick_idx];

  // ==========================================================================
  // Bank-stage checks
  // ==========================================================================

  always @(*) begin
    bk_older_idx = {IW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (older_vec[i]) bk_older_idx = i[IW-1:0];
    end
  end

  assign bk_older_hit = |older_vec;
  assign bk_bar_hit   = bar_block[bk_idx];

  // A fault ends the load at once. Otherwise it waits on the first hazard
  // found and checks again when woken.
  assign bk_hazard    = bk_valid & ~bk_fault & (bk_fwd_wait | bk_older_hit | bk_bar_hit);
  assign bk_done      = bk_fault | (bk_final & ~bk_hazard);
  assign bk_wait_kind = bk_fwd_wait ? WAIT_STB : bk_older_hit ? WAIT_LOAD : WAIT_BAR;
  assign bk_wait_idx  = bk_fwd_wait ? bk_fwd_wait_idx : bk_older_idx;

  // ==========================================================================
  // Kept word of a half-done load
  // ==========================================================================

  // Only the retained load can be half-done, so one buffer serves the queue.
  // Each word keeps its UE flag with its data.
  reg [  2*CRW_XLEN-1:0] keep_q;
  reg [CRW_DW_WORDS-1:0] keep_ue_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_q    <= {2 * CRW_XLEN{1'b0}};
      keep_ue_q <= {CRW_DW_WORDS{1'b0}};
    end else begin
      if (keep_we[0]) begin
        keep_q[CRW_XLEN-1:0] <= keep_wdata[CRW_XLEN-1:0];
        keep_ue_q[0]         <= keep_ue_wdata[0];
      end
      if (keep_we[1]) begin
        keep_q[2*CRW_XLEN-1:CRW_XLEN] <= keep_wdata[2*CRW_XLEN-1:CRW_XLEN];
        keep_ue_q[1]                  <= keep_ue_wdata[1];
      end
    end
  end

  assign keep_data = keep_q;
  assign keep_ue   = keep_ue_q;

endmodule
