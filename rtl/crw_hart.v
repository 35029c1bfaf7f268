// ============================================================================
// crw_hart.v : Per-hart issue, queues, PMP and writeback
// ============================================================================

module crw_hart (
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
    sd_valid,
    sd_tag,
    sd_data,
    cmt_valid,
    cmt_tag,
    sq_valid,
    sq_from,
    rsp_valid,
    rsp_tag,
    rsp_data,
    rsp_fault,
    rsp_cause,
    csr_req_valid,
    csr_req_ready,
    csr_req_write,
    csr_req_addr,
    csr_req_wdata,
    csr_rsp_valid,
    csr_rsp_rdata,
    csr_rsp_error,
    ld_valid_is,
    ld_waddr_is,
    ld_gnt_is,
    ld_rdata_wb,
    ld_rue_wb,
    st_valid_is,
    st_atom_is,
    st_dwaddr_is,
    st_wdata_is,
    st_wmask_is,
    st_kind_is,
    st_func_is,
    st_full,
    st_fill_is,
    st_ripe_is,
    st_freg_is,
    st_wo_freg_is,
    st_fwait_is,
    st_frel_is,
    st_gnt_is,
    st_fgnt_is,
    st_held_is,
    sc_ok_is,
    st_rdata_wb,
    st_rue_wb,
    nx_valid_is,
    nx_dwaddr_is,
    nx_wdata_is,
    nx_wmask_is,
    nx_fill_is,
    nx_freg_is,
    nx_gnt_is,
    pf_valid_is,
    pf_dwaddr_is,
    pf_freg_is,
    pf_gnt_is
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_csr.vh"

  // verilog_format: off
  input  wire                       clk;
  input  wire                       rst_ni;

  // ---------------------------------------------------------------- request
  input  wire                       req_valid;
  output wire                       req_ready;
  input  wire [CRW_OP_W-1:0]        req_op;
  input  wire [CRW_TAG_W-1:0]       req_tag;
  input  wire [CRW_XLEN-1:0]        req_addr;
  input  wire                       req_priv;
  input  wire                       req_aq;
  input  wire                       req_rl;
  input  wire [CRW_FENCE_SET_W-1:0] req_pred;
  input  wire [CRW_FENCE_SET_W-1:0] req_succ;

  // ---------------------------------------------------------------- store data, commit, squash
  input  wire                       sd_valid;
  input  wire [CRW_TAG_W-1:0]       sd_tag;
  input  wire [CRW_XLEN-1:0]        sd_data;
  input  wire                       cmt_valid;
  input  wire [CRW_TAG_W-1:0]       cmt_tag;
  input  wire                       sq_valid;
  input  wire [CRW_TAG_W-1:0]       sq_from;

  // ---------------------------------------------------------------- response
  output wire                       rsp_valid;
  output wire [CRW_TAG_W-1:0]       rsp_tag;
  output wire [CRW_XLEN-1:0]        rsp_data;
  output wire                       rsp_fault;
  output wire [CRW_CAUSE_W-1:0]     rsp_cause;

  // ---------------------------------------------------------------- PMP CSR
  input  wire                       csr_req_valid;
  output wire                       csr_req_ready;
  input  wire                       csr_req_write;
  input  wire [CRW_CSR_ADDR_W-1:0]  csr_req_addr;
  input  wire [CRW_XLEN-1:0]        csr_req_wdata;
  output wire                       csr_rsp_valid;
  output wire [CRW_XLEN-1:0]        csr_rsp_rdata;
  output wire                       csr_rsp_error;

  // ---------------------------------------------------------------- load lane
  output wire [CRW_DW_WORDS-1:0]    ld_valid_is;
  output wire [2*CRW_WADDR_W-1:0]   ld_waddr_is;
  input  wire [CRW_DW_WORDS-1:0]    ld_gnt_is;
  input  wire [2*CRW_XLEN-1:0]      ld_rdata_wb;
  input  wire [CRW_DW_WORDS-1:0]    ld_rue_wb;

  // ---------------------------------------------------------------- store lane
  output wire [CRW_DW_WORDS-1:0]    st_valid_is;
  output wire                       st_atom_is;
  output wire [CRW_DWADDR_W-1:0]    st_dwaddr_is;
  output wire [2*CRW_XLEN-1:0]      st_wdata_is;
  output wire [CRW_DW_BYTES-1:0]    st_wmask_is;
  output wire [CRW_KIND_W-1:0]      st_kind_is;
  output wire [CRW_AMO_FN_W-1:0]    st_func_is;
  output wire                       st_full;
  output wire [CRW_DW_WORDS-1:0]    st_fill_is;
  output wire [CRW_DW_WORDS-1:0]    st_ripe_is;
  output wire [CRW_DW_WORDS-1:0]    st_freg_is;
  output wire [CRW_DW_WORDS-1:0]    st_wo_freg_is;
  output wire [CRW_DW_WORDS-1:0]    st_fwait_is;
  output wire [CRW_NUM_BANKS*2-1:0] st_frel_is;
  input  wire [CRW_DW_WORDS-1:0]    st_gnt_is;
  input  wire [CRW_DW_WORDS-1:0]    st_fgnt_is;
  input  wire                       st_held_is;
  input  wire                       sc_ok_is;
  input  wire [CRW_XLEN-1:0]        st_rdata_wb;
  input  wire                       st_rue_wb;

  // ---------------------------------------------------------------- second entry
  output wire [CRW_DW_WORDS-1:0]    nx_valid_is;
  output wire [CRW_DWADDR_W-1:0]    nx_dwaddr_is;
  output wire [2*CRW_XLEN-1:0]      nx_wdata_is;
  output wire [CRW_DW_BYTES-1:0]    nx_wmask_is;
  output wire [CRW_DW_WORDS-1:0]    nx_fill_is;
  output wire [CRW_DW_WORDS-1:0]    nx_freg_is;
  input  wire [CRW_DW_WORDS-1:0]    nx_gnt_is;

  // ---------------------------------------------------------------- fill-ahead candidates
  output wire [CRW_PF_DEPTH*CRW_DW_WORDS-1:0] pf_valid_is;
  output wire [CRW_PF_DEPTH*CRW_DWADDR_W-1:0] pf_dwaddr_is;
  output wire [CRW_PF_DEPTH*CRW_DW_WORDS-1:0] pf_freg_is;
  input  wire [CRW_PF_DEPTH*CRW_DW_WORDS-1:0] pf_gnt_is;
  // verilog_format: on

  localparam integer IW = CRW_LDQ_IDX_W;
  localparam integer PW = CRW_STB_PTR_W;

  // ==========================================================================
  // Internal nets
  // ==========================================================================

  // ---------------------------------------------------------------- load queue
  wire [   CRW_LDQ_DEPTH-1:0] ldq_valid;
  wire                        ldq_free_avail;
  wire [              IW-1:0] ldq_free_idx;
  wire                        ldq_alloc_is;
  wire [       CRW_TAG_W-1:0] ldq_alloc_tag_is;
  wire [        CRW_XLEN-1:0] ldq_alloc_addr_is;
  wire                        ldq_alloc_priv_is;
  wire [  CRW_ACC_SIZE_W-1:0] ldq_alloc_size_is;
  wire                        ldq_alloc_unsigned_is;
  wire                        ldq_alloc_two_is;
  wire [              PW-1:0] ldq_alloc_tail_is;
  wire                        ldq_pass_is;
  wire [              IW-1:0] ldq_pass_idx_is;
  wire [    CRW_DW_WORDS-1:0] ldq_pass_need_is;
  wire [    CRW_DW_WORDS-1:0] ldq_pass_gnt_is;
  wire                        ldq_sel_retry;
  wire                        ldq_sel_ready;
  wire [              IW-1:0] ldq_sel_idx;
  wire [       CRW_TAG_W-1:0] ldq_sel_tag;
  wire [        CRW_XLEN-1:0] ldq_sel_addr;
  wire                        ldq_sel_priv;
  wire [  CRW_ACC_SIZE_W-1:0] ldq_sel_size;
  wire                        ldq_sel_unsigned;
  wire                        ldq_sel_two;
  wire [    CRW_DW_WORDS-1:0] ldq_sel_need;
  wire [              PW-1:0] ldq_sel_tail;
  wire                        ldq_bk_valid;
  wire [              IW-1:0] ldq_bk_idx;
  wire                        ldq_bk_final;
  wire                        ldq_bk_fault;
  wire                        ldq_bk_hazard;
  wire                        ldq_free_wb;
  wire [              IW-1:0] ldq_free_idx_wb;
  wire [    CRW_DW_WORDS-1:0] ldq_keep_we;
  wire [      2*CRW_XLEN-1:0] ldq_keep_data;
  wire [    CRW_DW_WORDS-1:0] ldq_keep_ue;

  // ---------------------------------------------------------------- store buffer
  wire                        alloc_valid_is;
  wire                        alloc_two_is;
  wire [       CRW_TAG_W-1:0] alloc_tag_is;
  wire [      CRW_KIND_W-1:0] alloc_kind_is;
  wire [    CRW_AMO_FN_W-1:0] alloc_func_is;
  wire                        alloc_aq_is;
  wire                        alloc_rl_is;
  wire [    CRW_DWADDR_W-1:0] alloc_dwaddr_is;
  wire [    CRW_DW_BYTES-1:0] alloc_mask0_is;
  wire [    CRW_DW_BYTES-1:0] alloc_mask1_is;
  wire [  CRW_BYTE_OFF_W-1:0] alloc_off_is;
  wire [   CRW_STB_IDX_W-1:0] alloc_idx_is;
  wire [              PW-1:0] stb_head_ptr;
  wire [              PW-1:0] stb_tail_ptr;
  wire [    CRW_DW_WORDS-1:0] stb_room;
  wire                        stb_empty;
  wire [   CRW_STB_DEPTH-1:0] stb_event;
  wire                        kill_valid_bk;
  wire [   CRW_STB_IDX_W-1:0] kill_idx_bk;
  wire                        kill_two_bk;
  wire                        pass_valid_bk;
  wire                        fwd_valid_bk;
  wire [   2*CRW_WADDR_W-1:0] fwd_waddr_bk;
  wire [2*CRW_WORD_BYTES-1:0] fwd_bmask_bk;
  wire [              PW-1:0] fwd_tail_bk;
  wire [2*CRW_WORD_BYTES-1:0] fwd_hit_bk;
  wire [      2*CRW_XLEN-1:0] fwd_data_bk;
  wire                        fwd_wait_bk;
  wire [   CRW_STB_IDX_W-1:0] fwd_wait_idx_bk;
  wire                        atom_req;
  wire [       CRW_TAG_W-1:0] atom_tag;
  wire [      CRW_KIND_W-1:0] atom_kind;
  wire                        atom_slot_is;

  // ---------------------------------------------------------------- PMP check
  wire                        chk_valid_bk;
  wire                        chk_priv_bk;
  wire                        chk_read_bk;
  wire                        chk_write_bk;
  wire                        chk_two_bk;
  wire [        CRW_XLEN-1:0] chk_addr_bk;
  wire                        chk_deny_bk;
  wire [    CRW_DW_WORDS-1:0] unused_chk_deny_word_bk;

  // ---------------------------------------------------------------- ordering
  wire                        bar_active;
  wire [   CRW_LDQ_DEPTH-1:0] bar_block;
  wire                        bar_set_is;
  wire [       CRW_TAG_W-1:0] bar_tag_is;
  wire [              PW-1:0] bar_tail_is;
  wire                        bar_loads_is;
  wire                        flt_valid_bk;
  wire                        flt_load_bk;
  wire                        flt_align_bk;
  wire                        flt_fault_bk;
  wire [     CRW_CAUSE_W-1:0] flt_cause_bk;

  // ---------------------------------------------------------------- writeback
  wire                        wb_valid;
  wire [       CRW_TAG_W-1:0] wb_tag;
  wire [     CRW_CLASS_W-1:0] wb_class;
  wire                        wb_fault;
  wire [     CRW_CAUSE_W-1:0] wb_cause;
  wire [  CRW_ACC_SIZE_W-1:0] wb_size;
  wire                        wb_unsigned;
  wire [  CRW_BYTE_OFF_W-1:0] wb_off;
  wire                        wb_two;
  wire                        wb_amo;
  wire [    CRW_DW_WORDS-1:0] wb_from_bank;
  wire [2*CRW_WORD_BYTES-1:0] wb_fwd_hit;
  wire [      2*CRW_XLEN-1:0] wb_fwd_data;
  wire                        wb_sc_ok;
  wire [      2*CRW_XLEN-1:0] wb_merged;
  wire [    CRW_DW_WORDS-1:0] wb_merged_ue;

  // ==========================================================================
  // Issue
  // ==========================================================================

  crw_agu u_agu (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .req_valid            (req_valid),
      .req_ready            (req_ready),
      .req_op               (req_op),
      .req_tag              (req_tag),
      .req_addr             (req_addr),
      .req_priv             (req_priv),
      .req_aq               (req_aq),
      .req_rl               (req_rl),
      .req_pred             (req_pred),
      .req_succ             (req_succ),
      .sq_valid             (sq_valid),
      .sq_from              (sq_from),
      .ldq_free_avail       (ldq_free_avail),
      .ldq_free_idx         (ldq_free_idx),
      .ldq_alloc_is         (ldq_alloc_is),
      .ldq_alloc_tag_is     (ldq_alloc_tag_is),
      .ldq_alloc_addr_is    (ldq_alloc_addr_is),
      .ldq_alloc_priv_is    (ldq_alloc_priv_is),
      .ldq_alloc_size_is    (ldq_alloc_size_is),
      .ldq_alloc_unsigned_is(ldq_alloc_unsigned_is),
      .ldq_alloc_two_is     (ldq_alloc_two_is),
      .ldq_alloc_tail_is    (ldq_alloc_tail_is),
      .ldq_pass_is          (ldq_pass_is),
      .ldq_pass_idx_is      (ldq_pass_idx_is),
      .ldq_pass_need_is     (ldq_pass_need_is),
      .ldq_pass_gnt_is      (ldq_pass_gnt_is),
      .ldq_sel_retry        (ldq_sel_retry),
      .ldq_sel_ready        (ldq_sel_ready),
      .ldq_sel_idx          (ldq_sel_idx),
      .ldq_sel_tag          (ldq_sel_tag),
      .ldq_sel_addr         (ldq_sel_addr),
      .ldq_sel_priv         (ldq_sel_priv),
      .ldq_sel_size         (ldq_sel_size),
      .ldq_sel_unsigned     (ldq_sel_unsigned),
      .ldq_sel_two          (ldq_sel_two),
      .ldq_sel_need         (ldq_sel_need),
      .ldq_sel_tail         (ldq_sel_tail),
      .ldq_bk_valid         (ldq_bk_valid),
      .ldq_bk_idx           (ldq_bk_idx),
      .ldq_bk_final         (ldq_bk_final),
      .ldq_bk_fault         (ldq_bk_fault),
      .ldq_bk_hazard        (ldq_bk_hazard),
      .ldq_free_wb          (ldq_free_wb),
      .ldq_free_idx_wb      (ldq_free_idx_wb),
      .ldq_keep_we          (ldq_keep_we),
      .alloc_valid_is       (alloc_valid_is),
      .alloc_two_is         (alloc_two_is),
      .alloc_tag_is         (alloc_tag_is),
      .alloc_kind_is        (alloc_kind_is),
      .alloc_func_is        (alloc_func_is),
      .alloc_aq_is          (alloc_aq_is),
      .alloc_rl_is          (alloc_rl_is),
      .alloc_dwaddr_is      (alloc_dwaddr_is),
      .alloc_mask0_is       (alloc_mask0_is),
      .alloc_mask1_is       (alloc_mask1_is),
      .alloc_off_is         (alloc_off_is),
      .alloc_idx_is         (alloc_idx_is),
      .stb_tail_ptr         (stb_tail_ptr),
      .stb_room             (stb_room),
      .stb_empty            (stb_empty),
      .kill_valid_bk        (kill_valid_bk),
      .kill_idx_bk          (kill_idx_bk),
      .kill_two_bk          (kill_two_bk),
      .fwd_valid_bk         (fwd_valid_bk),
      .fwd_waddr_bk         (fwd_waddr_bk),
      .fwd_bmask_bk         (fwd_bmask_bk),
      .fwd_tail_bk          (fwd_tail_bk),
      .fwd_hit_bk           (fwd_hit_bk),
      .fwd_data_bk          (fwd_data_bk),
      .atom_req             (atom_req),
      .atom_tag             (atom_tag),
      .atom_kind            (atom_kind),
      .atom_slot_is         (atom_slot_is),
      .st_gnt_is            (st_gnt_is),
      .sc_ok_is             (sc_ok_is),
      .ld_valid_is          (ld_valid_is),
      .ld_waddr_is          (ld_waddr_is),
      .ld_gnt_is            (ld_gnt_is),
      .chk_valid_bk         (chk_valid_bk),
      .chk_priv_bk          (chk_priv_bk),
      .chk_read_bk          (chk_read_bk),
      .chk_write_bk         (chk_write_bk),
      .chk_two_bk           (chk_two_bk),
      .chk_addr_bk          (chk_addr_bk),
      .bar_active           (bar_active),
      .bar_set_is           (bar_set_is),
      .bar_tag_is           (bar_tag_is),
      .bar_tail_is          (bar_tail_is),
      .bar_loads_is         (bar_loads_is),
      .flt_valid_bk         (flt_valid_bk),
      .flt_load_bk          (flt_load_bk),
      .flt_align_bk         (flt_align_bk),
      .flt_fault_bk         (flt_fault_bk),
      .flt_cause_bk         (flt_cause_bk),
      .wb_valid             (wb_valid),
      .wb_tag               (wb_tag),
      .wb_class             (wb_class),
      .wb_fault             (wb_fault),
      .wb_cause             (wb_cause),
      .wb_size              (wb_size),
      .wb_unsigned          (wb_unsigned),
      .wb_off               (wb_off),
      .wb_two               (wb_two),
      .wb_amo               (wb_amo),
      .wb_from_bank         (wb_from_bank),
      .wb_fwd_hit           (wb_fwd_hit),
      .wb_fwd_data          (wb_fwd_data),
      .wb_sc_ok             (wb_sc_ok)
  );

  // ==========================================================================
  // Load queue
  // ==========================================================================

  crw_ldq u_ldq (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .ldq_valid        (ldq_valid),
      .ldq_free_avail   (ldq_free_avail),
      .ldq_free_idx     (ldq_free_idx),
      .alloc_valid_is   (ldq_alloc_is),
      .alloc_tag_is     (ldq_alloc_tag_is),
      .alloc_addr_is    (ldq_alloc_addr_is),
      .alloc_priv_is    (ldq_alloc_priv_is),
      .alloc_size_is    (ldq_alloc_size_is),
      .alloc_unsigned_is(ldq_alloc_unsigned_is),
      .alloc_two_is     (ldq_alloc_two_is),
      .alloc_tail_is    (ldq_alloc_tail_is),
      .pass_valid_is    (ldq_pass_is),
      .pass_idx_is      (ldq_pass_idx_is),
      .pass_need_is     (ldq_pass_need_is),
      .pass_gnt_is      (ldq_pass_gnt_is),
      .sel_retry        (ldq_sel_retry),
      .sel_ready        (ldq_sel_ready),
      .sel_idx          (ldq_sel_idx),
      .sel_tag          (ldq_sel_tag),
      .sel_addr         (ldq_sel_addr),
      .sel_priv         (ldq_sel_priv),
      .sel_size         (ldq_sel_size),
      .sel_unsigned     (ldq_sel_unsigned),
      .sel_two          (ldq_sel_two),
      .sel_need         (ldq_sel_need),
      .sel_tail         (ldq_sel_tail),
      .bk_valid         (ldq_bk_valid),
      .bk_idx           (ldq_bk_idx),
      .bk_final         (ldq_bk_final),
      .bk_fault         (ldq_bk_fault),
      .bk_fwd_wait      (fwd_wait_bk),
      .bk_fwd_wait_idx  (fwd_wait_idx_bk),
      .bk_hazard        (ldq_bk_hazard),
      .wb_free_valid    (ldq_free_wb),
      .wb_free_idx      (ldq_free_idx_wb),
      .keep_we          (ldq_keep_we),
      .keep_wdata       (wb_merged),
      .keep_ue_wdata    (wb_merged_ue),
      .keep_data        (ldq_keep_data),
      .keep_ue          (ldq_keep_ue),
      .stb_event        (stb_event),
      .bar_block        (bar_block),
      .sq_valid         (sq_valid),
      .sq_from          (sq_from)
  );

  // ==========================================================================
  // Store buffer
  // ==========================================================================

  // The store buffer learns that an op passed its BK-stage checks, both
  // words and the TCM window, before it lets the op fill ahead.
  assign pass_valid_bk = chk_valid_bk & chk_write_bk & ~flt_fault_bk;

  crw_stb u_stb (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .alloc_valid_is (alloc_valid_is),
      .alloc_two_is   (alloc_two_is),
      .alloc_tag_is   (alloc_tag_is),
      .alloc_kind_is  (alloc_kind_is),
      .alloc_func_is  (alloc_func_is),
      .alloc_aq_is    (alloc_aq_is),
      .alloc_rl_is    (alloc_rl_is),
      .alloc_dwaddr_is(alloc_dwaddr_is),
      .alloc_mask0_is (alloc_mask0_is),
      .alloc_mask1_is (alloc_mask1_is),
      .alloc_off_is   (alloc_off_is),
      .alloc_idx_is   (alloc_idx_is),
      .stb_head_ptr   (stb_head_ptr),
      .stb_tail_ptr   (stb_tail_ptr),
      .stb_room       (stb_room),
      .stb_empty      (stb_empty),
      .stb_event      (stb_event),
      .sd_valid       (sd_valid),
      .sd_tag         (sd_tag),
      .sd_data        (sd_data),
      .kill_valid_bk  (kill_valid_bk),
      .kill_idx_bk    (kill_idx_bk),
      .kill_two_bk    (kill_two_bk),
      .pass_valid_bk  (pass_valid_bk),
      .pass_idx_bk    (kill_idx_bk),
      .pass_two_bk    (kill_two_bk),
      .cmt_valid      (cmt_valid),
      .cmt_tag        (cmt_tag),
      .sq_valid       (sq_valid),
      .sq_from        (sq_from),
      .fwd_valid_bk   (fwd_valid_bk),
      .fwd_waddr_bk   (fwd_waddr_bk),
      .fwd_bmask_bk   (fwd_bmask_bk),
      .fwd_tail_bk    (fwd_tail_bk),
      .fwd_hit_bk     (fwd_hit_bk),
      .fwd_data_bk    (fwd_data_bk),
      .fwd_wait_bk    (fwd_wait_bk),
      .fwd_wait_idx_bk(fwd_wait_idx_bk),
      .atom_req       (atom_req),
      .atom_tag       (atom_tag),
      .atom_kind      (atom_kind),
      .atom_slot_is   (atom_slot_is),
      .st_valid_is    (st_valid_is),
      .st_atom_is     (st_atom_is),
      .st_dwaddr_is   (st_dwaddr_is),
      .st_wdata_is    (st_wdata_is),
      .st_wmask_is    (st_wmask_is),
      .st_kind_is     (st_kind_is),
      .st_func_is     (st_func_is),
      .st_full        (st_full),
      .st_fill_is     (st_fill_is),
      .st_ripe_is     (st_ripe_is),
      .st_freg_is     (st_freg_is),
      .st_wo_freg_is  (st_wo_freg_is),
      .st_fwait_is    (st_fwait_is),
      .st_frel_is     (st_frel_is),
      .st_gnt_is      (st_gnt_is),
      .st_fgnt_is     (st_fgnt_is),
      .st_held_is     (st_held_is),
      .nx_valid_is    (nx_valid_is),
      .nx_dwaddr_is   (nx_dwaddr_is),
      .nx_wdata_is    (nx_wdata_is),
      .nx_wmask_is    (nx_wmask_is),
      .nx_fill_is     (nx_fill_is),
      .nx_freg_is     (nx_freg_is),
      .nx_gnt_is      (nx_gnt_is),
      .pf_valid_is    (pf_valid_is),
      .pf_dwaddr_is   (pf_dwaddr_is),
      .pf_freg_is     (pf_freg_is),
      .pf_gnt_is      (pf_gnt_is)
  );

  // ==========================================================================
  // PMP
  // ==========================================================================

  // The hart writes PMP registers only with no op in flight, so CSR
  // requests are never held off.
  assign csr_req_ready = 1'b1;

  crw_mpu u_mpu (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .csr_req_valid   (csr_req_valid),
      .csr_req_write   (csr_req_write),
      .csr_req_addr    (csr_req_addr),
      .csr_req_wdata   (csr_req_wdata),
      .csr_rsp_valid   (csr_rsp_valid),
      .csr_rsp_rdata   (csr_rsp_rdata),
      .csr_rsp_error   (csr_rsp_error),
      .chk_valid_bk    (chk_valid_bk),
      .chk_priv_bk     (chk_priv_bk),
      .chk_read_bk     (chk_read_bk),
      .chk_write_bk    (chk_write_bk),
      .chk_two_bk      (chk_two_bk),
      .chk_addr_bk     (chk_addr_bk),
      .chk_deny_bk     (chk_deny_bk),
      .chk_deny_word_bk(unused_chk_deny_word_bk)
  );

  // ==========================================================================
  // Ordering
  // ==========================================================================

  crw_ord u_ord (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .bar_set_is      (bar_set_is),
      .bar_tag_is      (bar_tag_is),
      .bar_tail_is     (bar_tail_is),
      .bar_loads_is    (bar_loads_is),
      .ldq_valid       (ldq_valid),
      .ldq_alloc_is    (ldq_alloc_is),
      .ldq_alloc_idx_is(ldq_free_idx),
      .stb_head_ptr    (stb_head_ptr),
      .sq_valid        (sq_valid),
      .sq_from         (sq_from),
      .bar_active      (bar_active),
      .bar_block       (bar_block),
      .flt_valid_bk    (flt_valid_bk),
      .flt_load_bk     (flt_load_bk),
      .flt_align_bk    (flt_align_bk),
      .flt_deny_bk     (chk_deny_bk),
      .flt_fault_bk    (flt_fault_bk),
      .flt_cause_bk    (flt_cause_bk)
  );

  // ==========================================================================
  // Writeback
  // ==========================================================================

  crw_wb u_wb (
      .wb_valid    (wb_valid),
      .wb_tag      (wb_tag),
      .wb_class    (wb_class),
      .wb_fault    (wb_fault),
      .wb_cause    (wb_cause),
      .wb_size     (wb_size),
      .wb_unsigned (wb_unsigned),
      .wb_off      (wb_off),
      .wb_two      (wb_two),
      .wb_amo      (wb_amo),
      .wb_from_bank(wb_from_bank),
      .wb_keep_data(ldq_keep_data),
      .wb_keep_ue  (ldq_keep_ue),
      .wb_fwd_hit  (wb_fwd_hit),
      .wb_fwd_data (wb_fwd_data),
      .wb_sc_ok    (wb_sc_ok),
      .ld_rdata_wb (ld_rdata_wb),
      .ld_rue_wb   (ld_rue_wb),
      .st_rdata_wb (st_rdata_wb),
      .st_rue_wb   (st_rue_wb),
      .wb_merged   (wb_merged),
      .wb_merged_ue(wb_merged_ue),
      .rsp_valid   (rsp_valid),
      .rsp_tag     (rsp_tag),
      .rsp_data    (rsp_data),
      .rsp_fault   (rsp_fault),
      .rsp_cause   (rsp_cause)
  );

endmodule
