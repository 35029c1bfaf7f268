// ============================================================================
// crw_agu.v : Request port, issue slot and stage registers
// ============================================================================

module crw_agu (
    clk,
    rst_ni,
    req_valid,
    req_ready,
    req_op,
    req_tag,
    req_addr,
    req_priv,
    req_aq,
    req_rl,
    req_pred,
    req_succ,
    sq_valid,
    sq_from,
    ldq_free_avail,
    ldq_free_idx,
    ldq_alloc_is,
    ldq_alloc_tag_is,
    ldq_alloc_addr_is,
    ldq_alloc_priv_is,
    ldq_alloc_size_is,
    ldq_alloc_unsigned_is,
    ldq_alloc_two_is,
    ldq_alloc_tail_is,
    ldq_pass_is,
    ldq_pass_idx_is,
    ldq_pass_need_is,
    ldq_pass_gnt_is,
    ldq_sel_retry,
    ldq_sel_ready,
    ldq_sel_idx,
    ldq_sel_tag,
    ldq_sel_addr,
    ldq_sel_priv,
    ldq_sel_size,
    ldq_sel_unsigned,
    ldq_sel_two,
    ldq_sel_need,
    ldq_sel_tail,
    ldq_bk_valid,
    ldq_bk_idx,
    ldq_bk_final,
    ldq_bk_fault,
    ldq_bk_hazard,
    ldq_free_wb,
    ldq_free_idx_wb,
    ldq_keep_we,
    alloc_valid_is,
    alloc_two_is,
    alloc_tag_is,
    alloc_kind_is,
    alloc_func_is,
    alloc_aq_is,
    alloc_rl_is,
    alloc_dwaddr_is,
    alloc_mask0_is,
    alloc_mask1_is,
    alloc_off_is,
    alloc_idx_is,
    stb_tail_ptr,
    stb_room,
    stb_empty,
    kill_valid_bk,
    kill_idx_bk,
    kill_two_bk,
    fwd_valid_bk,
    fwd_waddr_bk,
    fwd_bmask_bk,
    fwd_tail_bk,
    fwd_hit_bk,
    fwd_data_bk,
    atom_req,
    atom_tag,
    atom_kind,
    atom_slot_is,
    st_gnt_is,
    sc_ok_is,
    ld_valid_is,
    ld_waddr_is,
    ld_gnt_is,
    chk_valid_bk,
    chk_priv_bk,
    chk_read_bk,
    chk_write_bk,
    chk_two_bk,
    chk_addr_bk,
    bar_active,
    bar_set_is,
    bar_tag_is,
    bar_tail_is,
    bar_loads_is,
    flt_valid_bk,
    flt_load_bk,
    flt_align_bk,
    flt_fault_bk,
    flt_cause_bk,
    wb_valid,
    wb_tag,
    wb_class,
    wb_fault,
    wb_cause,
    wb_size,
    wb_unsigned,
    wb_off,
    wb_two,
    wb_amo,
    wb_from_bank,
    wb_fwd_hit,
    wb_fwd_data,
    wb_sc_ok
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  // ---------------------------------------------------------------- pass type
  localparam integer PASS_W = 3;
  localparam [PASS_W-1:0] PASS_LOAD = 3'd0;
  localparam [PASS_W-1:0] PASS_STORE = 3'd1;
  localparam [PASS_W-1:0] PASS_ATOM = 3'd2;
  localparam [PASS_W-1:0] PASS_ACK = 3'd3;
  localparam [PASS_W-1:0] PASS_PERF = 3'd4;

  localparam integer IW = CRW_LDQ_IDX_W;
  localparam integer PW = CRW_STB_PTR_W;

  // verilog_format: off
  input  wire                        clk;
  input  wire                        rst_ni;

  // ---------------------------------------------------------------- request
  input  wire                        req_valid;
  output wire                        req_ready;
  input  wire [CRW_OP_W-1:0]         req_op;
  input  wire [CRW_TAG_W-1:0]        req_tag;
  input  wire [CRW_XLEN-1:0]         req_addr;
  input  wire                        req_priv;
  input  wire                        req_aq;
  input  wire                        req_rl;
  input  wire [CRW_FENCE_SET_W-1:0]  req_pred;
  input  wire [CRW_FENCE_SET_W-1:0]  req_succ;
  input  wire                        sq_valid;
  input  wire [CRW_TAG_W-1:0]        sq_from;

  // ---------------------------------------------------------------- load queue allocation
  input  wire                        ldq_free_avail;
  input  wire [IW-1:0]               ldq_free_idx;
  output wire                        ldq_alloc_is;
  output wire [CRW_TAG_W-1:0]        ldq_alloc_tag_is;
  output wire [CRW_XLEN-1:0]         ldq_alloc_addr_is;
  output wire                        ldq_alloc_priv_is;
  output wire [CRW_ACC_SIZE_W-1:0]   ldq_alloc_size_is;
  output wire                        ldq_alloc_unsigned_is;
  output wire                        ldq_alloc_two_is;
  output wire [PW-1:0]               ldq_alloc_tail_is;

  // ---------------------------------------------------------------- load queue pass
  output wire                        ldq_pass_is;
  output wire [IW-1:0]               ldq_pass_idx_is;
  output wire [CRW_DW_WORDS-1:0]     ldq_pass_need_is;
  output wire [CRW_DW_WORDS-1:0]     ldq_pass_gnt_is;
  input  wire                        ldq_sel_retry;
  input  wire                        ldq_sel_ready;
  input  wire [IW-1:0]               ldq_sel_idx;
  input  wire [CRW_TAG_W-1:0]        ldq_sel_tag;
  input  wire [CRW_XLEN-1:0]         ldq_sel_addr;
  input  wire                        ldq_sel_priv;
  input  wire [CRW_ACC_SIZE_W-1:0]   ldq_sel_size;
  input  wire                        ldq_sel_unsigned;
  input  wire                        ldq_sel_two;
  input  wire [CRW_DW_WORDS-1:0]     ldq_sel_need;
  input  wire [PW-1:0]               ldq_sel_tail;

  // ---------------------------------------------------------------- load queue bank and writeback stage
  output wire                        ldq_bk_valid;
  output wire [IW-1:0]               ldq_bk_idx;
  output wire                        ldq_bk_final;
  output wire                        ldq_bk_fault;
  input  wire                        ldq_bk_hazard;
  output wire                        ldq_free_wb;
  output wire [IW-1:0]               ldq_free_idx_wb;
  output wire [CRW_DW_WORDS-1:0]     ldq_keep_we;

  // ---------------------------------------------------------------- store buffer allocation
  output wire                        alloc_valid_is;
  output wire                        alloc_two_is;
  output wire [CRW_TAG_W-1:0]        alloc_tag_is;
  output wire [CRW_KIND_W-1:0]       alloc_kind_is;
  output wire [CRW_AMO_FN_W-1:0]     alloc_func_is;
  output wire                        alloc_aq_is;
  output wire                        alloc_rl_is;
  output wire [CRW_DWADDR_W-1:0]     alloc_dwaddr_is;
  output wire [CRW_DW_BYTES-1:0]     alloc_mask0_is;
  output wire [CRW_DW_BYTES-1:0]     alloc_mask1_is;
  output wire [CRW_BYTE_OFF_W-1:0]   alloc_off_is;
  input  wire [CRW_STB_IDX_W-1:0]    alloc_idx_is;
  input  wire [PW-1:0]               stb_tail_ptr;
  input  wire [CRW_DW_WORDS-1:0]     stb_room;
  input  wire                        stb_empty;

  // ---------------------------------------------------------------- store buffer check and forwarding
  output wire                        kill_valid_bk;
  output wire [CRW_STB_IDX_W-1:0]    kill_idx_bk;
  output wire                        kill_two_bk;
  output wire                        fwd_valid_bk;
  output wire [2*CRW_WADDR_W-1:0]    fwd_waddr_bk;
  output wire [2*CRW_WORD_BYTES-1:0] fwd_bmask_bk;
  output wire [PW-1:0]               fwd_tail_bk;
  input  wire [2*CRW_WORD_BYTES-1:0] fwd_hit_bk;
  input  wire [2*CRW_XLEN-1:0]       fwd_data_bk;

  // ---------------------------------------------------------------- atomic at head
  input  wire                        atom_req;
  input  wire [CRW_TAG_W-1:0]        atom_tag;
  input  wire [CRW_KIND_W-1:0]       atom_kind;
  output wire                        atom_slot_is;
  input  wire [CRW_DW_WORDS-1:0]     st_gnt_is;
  input  wire                        sc_ok_is;

  // ---------------------------------------------------------------- load lane
  output wire [CRW_DW_WORDS-1:0]     ld_valid_is;
  output wire [2*CRW_WADDR_W-1:0]    ld_waddr_is;
  input  wire [CRW_DW_WORDS-1:0]     ld_gnt_is;

  // ---------------------------------------------------------------- PMP check
  output wire                        chk_valid_bk;
  output wire                        chk_priv_bk;
  output wire                        chk_read_bk;
  output wire                        chk_write_bk;
  output wire                        chk_two_bk;
  output wire [CRW_XLEN-1:0]         chk_addr_bk;

  // ---------------------------------------------------------------- ordering
  input  wire                        bar_active;
  output wire                        bar_set_is;
  output wire [CRW_TAG_W-1:0]        bar_tag_is;
  output wire [PW-1:0]               bar_tail_is;
  output wire                        bar_loads_is;
  output wire                        flt_valid_bk;
  output wire                        flt_load_bk;
  output wire                        flt_align_bk;
  input  wire                        flt_fault_bk;
  input  wire [CRW_CAUSE_W-1:0]      flt_cause_bk;

  // ---------------------------------------------------------------- writeback
  output wire                        wb_valid;
  output wire [CRW_TAG_W-1:0]        wb_tag;
  output wire [CRW_CLASS_W-1:0]      wb_class;
  output wire                        wb_fault;
  output wire [CRW_CAUSE_W-1:0]      wb_cause;
  output wire [CRW_ACC_SIZE_W-1:0]   wb_size;
  output wire                        wb_unsigned;
  output wire [CRW_BYTE_OFF_W-1:0]   wb_off;
  output wire                        wb_two;
  output wire                        wb_amo;
  output wire [CRW_DW_WORDS-1:0]     wb_from_bank;
  output wire [2*CRW_WORD_BYTES-1:0] wb_fwd_hit;
  output wire [2*CRW_XLEN-1:0]       wb_fwd_data;
  output wire                        wb_sc_ok;
  // verilog_format: on

  // ==========================================================================
  // Request decode
  // ==========================================================================

  wire                       op_load;
  wire                       op_store;
  wire                       op_lr;
  wire                       op_sc;
  wire                       op_amo;
  wire                       op_atom;
  wire                       op_fence;
  wire [CRW_FENCE_SET_W-1:0] fence_pred;
  wire [CRW_FENCE_SET_W-1:0] fence_succ;
  wire                       fence_after_w;
  wire                       bar_op;
  wire [ CRW_ACC_SIZE_W-1:0] req_size;
  wire [ CRW_WORD_BYTES-1:0] req_bytes;
  wire [               15:0] req_dword_mask;
  wire                       req_two;
  wire                       req_st_two;
  wire [     CRW_KIND_W-1:0] req_kind;

  assign op_load  = (req_op == CRW_OP_LB)  | (req_op == CRW_OP_LH) | (req_op == CRW_OP_LW) |
                    (req_op == CRW_OP_LBU) | (req_op == CRW_OP_LHU);
  assign op_store = (req_op == CRW_OP_SB) | (req_op == CRW_OP_SH) | (req_op == CRW_OP_SW);
  assign op_lr = (req_op == CRW_OP_LR);
  assign op_sc = (req_op == CRW_OP_SC);
  assign op_amo = (req_op >= CRW_OP_AMOSWAP) & (req_op <= CRW_OP_AMOMAXU);
  assign op_atom = op_lr | op_sc | op_amo;
  assign op_fence = (req_op == CRW_OP_FENCE) | (req_op == CRW_OP_FENCE_TSO);

  // FENCE.TSO orders as FENCE RW,RW
  assign fence_pred = (req_op == CRW_OP_FENCE_TSO) ? 4'b0011 : req_pred;
  assign fence_succ = (req_op == CRW_OP_FENCE_TSO) ? 4'b0011 : req_succ;
  assign fence_after_w = op_fence & fence_pred[CRW_FENCE_W_BIT];
  assign bar_op = (op_fence & fence_succ[CRW_FENCE_R_BIT]) | (op_atom & req_aq);

  // word split and byte mask over the 64-bit word pair
  assign req_size = op_atom ? CRW_SIZE_W : req_op[1:0];
  assign req_bytes      = (req_size == CRW_SIZE_B) ? 4'b0001 :
                          (req_size == CRW_SIZE_H) ? 4'b0011 : 4'b1111;
  assign req_dword_mask = {12'h000, req_bytes} << req_addr[2:0];
  assign req_two        = ~op_atom & (((req_size == CRW_SIZE_H) & (&req_addr[1:0])) |
                                      ((req_size == CRW_SIZE_W) & (|req_addr[1:0])));
  assign req_st_two = op_store & (|req_dword_mask[15:8]);

  assign req_kind = op_lr  ? CRW_KIND_LR  :
                    op_sc  ? CRW_KIND_SC  :
                    op_amo ? CRW_KIND_AMO : CRW_KIND_STORE;

  // ==========================================================================
  // Request ready and slot select
  // ==========================================================================

  wire slot_new;
  wire class_ready;
  wire accept;
  wire sel_atom;
  wire pass_old;
  wire pass_new;
  wire pass_load;

  // The slot goes to a retained load, then the atomic at the head, then a
  // woken load, then the port. All three are registered state.
  assign slot_new = ~ldq_sel_retry & ~atom_req & ~ldq_sel_ready;
  assign class_ready = op_load  ? ldq_free_avail :
                       op_store ? (req_st_two ? stb_room[1] : stb_room[0]) :
                       op_atom  ? (stb_room[0] & ~(req_aq & bar_active)) :
                       op_fence ? ((~fence_after_w | stb_empty) & ~(bar_op & bar_active)) :
                                  1'b1;
  assign req_ready = slot_new & class_ready;
  assign accept = req_valid & req_ready;

  assign sel_atom = ~ldq_sel_retry & atom_req;
  assign atom_slot_is = sel_atom;
  assign pass_old = ldq_sel_retry | (~atom_req & ldq_sel_ready);
  assign pass_new = accept & op_load;
  assign pass_load = pass_old | pass_new;

  // ==========================================================================
  // Issue stage
  // ==========================================================================

  wire [   CRW_TAG_W-1:0] is_tag;
  wire [   CRW_TAG_W-1:0] is_sq_dist;
  wire                    is_squashed;
  wire [    CRW_XLEN-1:0] pass_addr;
  wire [CRW_DW_WORDS-1:0] pass_need;
  wire [          IW-1:0] pass_idx;
  wire [ CRW_WADDR_W-1:0] pass_w0;
  wire [CRW_DW_WORDS-1:0] pass_gnt;
  wire                    pass_final;
  wire                    pass_cut;
  wire                    load_go;
  wire                    perf_go;
  wire                    req_go;
  wire                    is_go;
  wire [      PASS_W-1:0] is_type;

  // Committed atomics are never squashed.
  assign is_tag = sel_atom ? atom_tag : pass_old ? ldq_sel_tag : req_tag;
  assign is_sq_dist = is_tag - sq_from;
  assign is_squashed = sq_valid & ~is_sq_dist[CRW_TAG_W-1] & ~sel_atom;

  // load lane, both words of a split access in one slot
  assign pass_addr = pass_old ? ldq_sel_addr : req_addr;
  assign pass_need = pass_old ? ldq_sel_need : {req_two, 1'b1};
  assign pass_idx = pass_old ? ldq_sel_idx : ldq_free_idx;
  assign pass_w0 = pass_addr[CRW_TCM_AW-1:2];
  assign ld_valid_is = pass_load ? pass_need : 2'b00;
  assign ld_waddr_is = {pass_w0 + 1'b1, pass_w0};
  assign pass_gnt = ld_gnt_is & ld_valid_is;
  assign pass_final = ~|(pass_need & ~pass_gnt);

  // load queue
  assign ldq_alloc_is = pass_new & ~is_squashed;
  assign ldq_alloc_tag_is = req_tag;
  assign ldq_alloc_addr_is = req_addr;
  assign ldq_alloc_priv_is = req_priv;
  assign ldq_alloc_size_is = req_size;
  assign ldq_alloc_unsigned_is = req_op[2];
  assign ldq_alloc_two_is = req_two;
  assign ldq_alloc_tail_is = stb_tail_ptr;
  assign ldq_pass_is = pass_load & ~is_squashed;
  assign ldq_pass_idx_is = pass_idx;
  assign ldq_pass_need_is = pass_need;
  assign ldq_pass_gnt_is = pass_gnt;

  // store buffer
  assign alloc_valid_is = accept & (op_store | op_atom) & ~is_squashed;
  assign alloc_two_is = req_st_two;
  assign alloc_tag_is = req_tag;
  assign alloc_kind_is = req_kind;
  assign alloc_func_is   = op_amo ? (req_op[CRW_AMO_FN_W-1:0] - CRW_OP_AMOSWAP[CRW_AMO_FN_W-1:0])
                                  : CRW_AMO_SWAP;
  assign alloc_aq_is = op_atom & req_aq;
  assign alloc_rl_is = op_atom & req_rl;
  assign alloc_dwaddr_is = req_addr[CRW_TCM_AW-1:3];
  assign alloc_mask0_is = req_dword_mask[7:0];
  assign alloc_mask1_is = req_st_two ? req_dword_mask[15:8] : {CRW_DW_BYTES{1'b0}};
  assign alloc_off_is = req_addr[1:0];

  // barrier, an atomic covers its own entry
  assign bar_set_is = accept & bar_op & ~is_squashed;
  assign bar_tag_is = req_tag;
  assign bar_tail_is = op_atom ? stb_tail_ptr + 1'b1 : stb_tail_ptr;
  assign bar_loads_is = op_fence & fence_pred[CRW_FENCE_R_BIT];

  // ==========================================================================
  // Issue to bank register
  // ==========================================================================

  reg                       bk_valid_q;
  reg  [        PASS_W-1:0] bk_type_q;
  reg  [     CRW_TAG_W-1:0] bk_tag_q;
  reg  [      CRW_XLEN-1:0] bk_addr_q;
  reg                       bk_priv_q;
  reg  [CRW_ACC_SIZE_W-1:0] bk_size_q;
  reg                       bk_uns_q;
  reg                       bk_two_q;
  reg  [    CRW_KIND_W-1:0] bk_kind_q;
  reg                       bk_sc_ok_q;
  reg  [            IW-1:0] bk_idx_q;
  reg  [  CRW_DW_WORDS-1:0] bk_gnt_q;
  reg                       bk_final_q;
  reg  [            PW-1:0] bk_tail_q;
  reg  [ CRW_STB_IDX_W-1:0] bk_stb_idx_q;
  reg                       bk_stb_two_q;

  wire                      bk_load;
  wire                      bk_store;
  wire                      bk_atom;
  wire                      bk_perf;
  wire                      bk_checked;
  wire                      bk_fault;
  wire [     CRW_TAG_W-1:0] bk_sq_dist;
  wire                      bk_squashed;

  // A retained pass is dropped when the earlier pass of the same load
  // faults or waits in BK in this cycle.
  assign pass_cut = pass_old & bk_load & (bk_fault | ldq_bk_hazard) & (bk_idx_q == ldq_sel_idx);
  assign load_go = pass_load & (|pass_gnt) & ~pass_cut & ~is_squashed;
  assign perf_go = sel_atom & (|st_gnt_is);
  assign req_go = accept & ~op_load & ~is_squashed;
  assign is_go = load_go | perf_go | req_go;
  assign is_type  = perf_go  ? PASS_PERF  :
                    load_go  ? PASS_LOAD  :
                    op_store ? PASS_STORE :
                    op_atom  ? PASS_ATOM  : PASS_ACK;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bk_valid_q   <= 1'b0;
      bk_type_q    <= PASS_ACK;
      bk_tag_q     <= {CRW_TAG_W{1'b0}};
      bk_addr_q    <= {CRW_XLEN{1'b0}};
      bk_priv_q    <= 1'b0;
      bk_size_q    <= 2'd0;
      bk_uns_q     <= 1'b0;
      bk_two_q     <= 1'b0;
      bk_kind_q    <= CRW_KIND_STORE;
      bk_sc_ok_q   <= 1'b0;
      bk_idx_q     <= {IW{1'b0}};
      bk_gnt_q     <= 2'b00;
      bk_final_q   <= 1'b0;
      bk_tail_q    <= {PW{1'b0}};
      bk_stb_idx_q <= {CRW_STB_IDX_W{1'b0}};
      bk_stb_two_q <= 1'b0;
    end else begin
      bk_valid_q <= is_go;
      if (is_go) begin
        bk_type_q    <= is_type;
        bk_tag_q     <= is_tag;
        bk_addr_q    <= pass_addr;
        bk_priv_q    <= pass_old ? ldq_sel_priv : req_priv;
        bk_size_q    <= pass_old ? ldq_sel_size : req_size;
        bk_uns_q     <= pass_old ? ldq_sel_unsigned : req_op[2];
        bk_two_q     <= pass_old ? ldq_sel_two : req_two;
        bk_kind_q    <= sel_atom ? atom_kind : req_kind;
        bk_sc_ok_q   <= sc_ok_is;
        bk_idx_q     <= pass_idx;
        bk_gnt_q     <= pass_gnt;
        bk_final_q   <= pass_final;
        bk_tail_q    <= pass_old ? ldq_sel_tail : stb_tail_ptr;
        bk_stb_idx_q <= alloc_idx_is;
        bk_stb_two_q <= req_st_two;
      end
    end
  end

  // ==========================================================================
  // Bank stage
  // ==========================================================================

  wire [   CRW_WADDR_W-1:0] bk_w0;
  wire [CRW_WORD_BYTES-1:0] bk_bytes;
  wire [  CRW_DW_BYTES-1:0] bk_mask;

  assign bk_load = bk_valid_q & (bk_type_q == PASS_LOAD);
  assign bk_store = bk_valid_q & (bk_type_q == PASS_STORE);
  assign bk_atom = bk_valid_q & (bk_type_q == PASS_ATOM);
  assign bk_perf = bk_valid_q & (bk_type_q == PASS_PERF);
  assign bk_checked = bk_load | bk_store | bk_atom;

  // PMP and window check
  assign chk_valid_bk = bk_checked;
  assign chk_priv_bk = bk_priv_q;
  assign chk_read_bk = bk_load | (bk_atom & (bk_kind_q != CRW_KIND_SC));
  assign chk_write_bk = bk_store | (bk_atom & (bk_kind_q != CRW_KIND_LR));
  assign chk_two_bk = bk_two_q & (bk_load | bk_store);
  assign chk_addr_bk = bk_addr_q;

  assign flt_valid_bk = bk_checked;
  assign flt_load_bk = bk_load | (bk_atom & (bk_kind_q == CRW_KIND_LR));
  assign flt_align_bk = bk_atom & (|bk_addr_q[1:0]);
  assign bk_fault = flt_fault_bk;

  // forwarding lookup for the words read in this pass
  assign bk_w0 = bk_addr_q[CRW_TCM_AW-1:2];
  assign bk_bytes     = (bk_size_q == CRW_SIZE_B) ? 4'b0001 :
                        (bk_size_q == CRW_SIZE_H) ? 4'b0011 : 4'b1111;
  assign bk_mask = {4'b0000, bk_bytes} << bk_addr_q[1:0];
  assign fwd_valid_bk = bk_load;
  assign fwd_waddr_bk = {bk_w0 + 1'b1, bk_w0};
  assign fwd_bmask_bk = {bk_mask[7:4] & {4{bk_gnt_q[1]}}, bk_mask[3:0] & {4{bk_gnt_q[0]}}};
  assign fwd_tail_bk = bk_tail_q;

  // load queue
  assign ldq_bk_valid = bk_load;
  assign ldq_bk_idx = bk_idx_q;
  assign ldq_bk_final = bk_final_q;
  assign ldq_bk_fault = bk_fault;

  // failed store or atomic
  assign kill_valid_bk = (bk_store | bk_atom) & bk_fault;
  assign kill_idx_bk = bk_stb_idx_q;
  assign kill_two_bk = bk_stb_two_q & bk_store;

  assign bk_sq_dist = bk_tag_q - sq_from;
  assign bk_squashed = sq_valid & ~bk_sq_dist[CRW_TAG_W-1] & ~bk_perf;

  // ==========================================================================
  // Bank to writeback register
  // ==========================================================================

  reg                         wb_valid_q;
  reg                         wb_rsp_q;
  reg                         wb_keep_q;
  reg                         wb_free_q;
  reg  [       CRW_TAG_W-1:0] wb_tag_q;
  reg  [     CRW_CLASS_W-1:0] wb_class_q;
  reg                         wb_fault_q;
  reg  [     CRW_CAUSE_W-1:0] wb_cause_q;
  reg  [  CRW_ACC_SIZE_W-1:0] wb_size_q;
  reg                         wb_uns_q;
  reg  [  CRW_BYTE_OFF_W-1:0] wb_off_q;
  reg                         wb_two_q;
  reg                         wb_amo_q;
  reg  [    CRW_DW_WORDS-1:0] wb_gnt_q;
  reg  [2*CRW_WORD_BYTES-1:0] wb_hit_q;
  reg  [      2*CRW_XLEN-1:0] wb_data_q;
  reg                         wb_sc_ok_q;
  reg  [              IW-1:0] wb_idx_q;

  wire                        bk_go;
  wire                        bk_rsp;
  wire [     CRW_CLASS_W-1:0] bk_class;

  // A load that waits drops its read. An atomic that passes its check
  // answers later from the store lane.
  assign bk_go = bk_valid_q & ~bk_squashed & ~ldq_bk_hazard;
  assign bk_rsp = bk_load ? (bk_fault | bk_final_q) : (~bk_atom | bk_fault);
  assign bk_class = bk_perf ? ((bk_kind_q == CRW_KIND_SC) ? CRW_CLASS_SC : CRW_CLASS_ATOMIC) :
                    (bk_load & ~bk_fault) ? CRW_CLASS_LOAD : CRW_CLASS_ACK;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_rsp_q   <= 1'b0;
      wb_keep_q  <= 1'b0;
      wb_free_q  <= 1'b0;
      wb_tag_q   <= {CRW_TAG_W{1'b0}};
      wb_class_q <= CRW_CLASS_ACK;
      wb_fault_q <= 1'b0;
      wb_cause_q <= CRW_CAUSE_NONE;
      wb_size_q  <= 2'd0;
      wb_uns_q   <= 1'b0;
      wb_off_q   <= 2'd0;
      wb_two_q   <= 1'b0;
      wb_amo_q   <= 1'b0;
      wb_gnt_q   <= 2'b00;
      wb_hit_q   <= {2 * CRW_WORD_BYTES{1'b0}};
      wb_data_q  <= {2 * CRW_XLEN{1'b0}};
      wb_sc_ok_q <= 1'b0;
      wb_idx_q   <= {IW{1'b0}};
    end else begin
      wb_valid_q <= bk_go;
      if (bk_go) begin
        wb_rsp_q   <= bk_rsp;
        wb_keep_q  <= bk_load & ~bk_fault & ~bk_final_q;
        wb_free_q  <= bk_load & (bk_fault | bk_final_q);
        wb_tag_q   <= bk_tag_q;
        wb_class_q <= bk_class;
        wb_fault_q <= bk_fault;
        wb_cause_q <= flt_cause_bk;
        wb_size_q  <= bk_size_q;
        wb_uns_q   <= bk_uns_q;
        wb_off_q   <= bk_addr_q[1:0];
        wb_two_q   <= bk_two_q;
        wb_amo_q   <= bk_perf & (bk_kind_q == CRW_KIND_AMO);
        wb_gnt_q   <= bk_gnt_q;
        wb_hit_q   <= fwd_hit_bk;
        wb_data_q  <= fwd_data_bk;
        wb_sc_ok_q <= bk_sc_ok_q;
        wb_idx_q   <= bk_idx_q;
      end
    end
  end

  // ==========================================================================
  // Writeback stage
  // ==========================================================================

  assign wb_valid        = wb_valid_q & wb_rsp_q;
  assign wb_tag          = wb_tag_q;
  assign wb_class        = wb_class_q;
  assign wb_fault        = wb_fault_q;
  assign wb_cause        = wb_cause_q;
  assign wb_size         = wb_size_q;
  assign wb_unsigned     = wb_uns_q;
  assign wb_off          = wb_off_q;
  assign wb_two          = wb_two_q;
  assign wb_amo          = wb_amo_q;
  assign wb_from_bank    = wb_gnt_q;
  assign wb_fwd_hit      = wb_hit_q;
  assign wb_fwd_data     = wb_data_q;
  assign wb_sc_ok        = wb_sc_ok_q;

  assign ldq_free_wb     = wb_valid_q & wb_free_q;
  assign ldq_free_idx_wb = wb_idx_q;
  assign ldq_keep_we     = (wb_valid_q & wb_keep_q) ? wb_gnt_q : 2'b00;

endmodule
