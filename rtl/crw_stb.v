// ============================================================================
// crw_stb.v : Per-hart store buffer with forwarding and drain
// ============================================================================

module crw_stb (
    clk,
    rst_ni,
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
    stb_head_ptr,
    stb_tail_ptr,
    stb_room,
    stb_empty,
    stb_event,
    sd_valid,
    sd_tag,
    sd_data,
    kill_valid_bk,
    kill_idx_bk,
    kill_two_bk,
    pass_valid_bk,
    pass_idx_bk,
    pass_two_bk,
    cmt_valid,
    cmt_tag,
    sq_valid,
    sq_from,
    fwd_valid_bk,
    fwd_waddr_bk,
    fwd_bmask_bk,
    fwd_tail_bk,
    fwd_hit_bk,
    fwd_data_bk,
    fwd_wait_bk,
    fwd_wait_idx_bk,
    atom_req,
    atom_tag,
    atom_kind,
    atom_slot_is,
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

  // ---------------------------------------------------------------- sizes
  // The byte proofs run at four entries. The hart keeps the default.
  parameter integer DEPTH = CRW_STB_DEPTH;

  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer PTR_W = IDX_W + 1;
  localparam integer DW_BYTES = CRW_DW_BYTES;
  localparam integer DW_BITS = 8 * CRW_DW_BYTES;
  localparam integer HALF_BYTES = CRW_DW_BYTES / CRW_DW_WORDS;
  localparam integer LD_BYTES = CRW_DW_WORDS * CRW_WORD_BYTES;
  localparam integer LD_BITS = CRW_DW_WORDS * CRW_XLEN;
  localparam integer LD_WADDR_W = CRW_DW_WORDS * CRW_WADDR_W;
  localparam integer ROOM_W = 2;
  localparam integer DEPTH_LESS = DEPTH - 1;
  localparam integer ONE = 1;
  localparam integer TWO = 2;
  localparam integer PF_HALVES = CRW_PF_DEPTH * CRW_DW_WORDS;
  localparam integer PF_DWADDR_W = CRW_PF_DEPTH * CRW_DWADDR_W;
  localparam integer HALVES = DEPTH * CRW_DW_WORDS;
  localparam integer LANE_FREGS = 2;
  localparam integer FREL_W = CRW_NUM_BANKS * LANE_FREGS;

  localparam [PTR_W-1:0] FULL_COUNT = DEPTH[PTR_W-1:0];
  localparam [PTR_W-1:0] NEAR_FULL = DEPTH_LESS[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = ONE[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_TWO = TWO[PTR_W-1:0];

  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_ni;

  // ---------------------------------------------------------------- allocation
  input  wire                      alloc_valid_is;
  input  wire                      alloc_two_is;
  input  wire [CRW_TAG_W-1:0]      alloc_tag_is;
  input  wire [CRW_KIND_W-1:0]     alloc_kind_is;
  input  wire [CRW_AMO_FN_W-1:0]   alloc_func_is;
  input  wire                      alloc_aq_is;
  input  wire                      alloc_rl_is;
  input  wire [CRW_DWADDR_W-1:0]   alloc_dwaddr_is;
  input  wire [CRW_DW_BYTES-1:0]   alloc_mask0_is;
  input  wire [CRW_DW_BYTES-1:0]   alloc_mask1_is;
  input  wire [CRW_BYTE_OFF_W-1:0] alloc_off_is;
  output wire [IDX_W-1:0]          alloc_idx_is;

  // ---------------------------------------------------------------- occupancy
  output wire [PTR_W-1:0]          stb_head_ptr;
  output wire [PTR_W-1:0]          stb_tail_ptr;
  output wire [ROOM_W-1:0]         stb_room;
  output wire                      stb_empty;
  output wire [DEPTH-1:0]          stb_event;

  // ---------------------------------------------------------------- store data
  input  wire                      sd_valid;
  input  wire [CRW_TAG_W-1:0]      sd_tag;
  input  wire [CRW_XLEN-1:0]       sd_data;

  // ---------------------------------------------------------------- check result
  input  wire                      kill_valid_bk;
  input  wire [IDX_W-1:0]          kill_idx_bk;
  input  wire                      kill_two_bk;
  input  wire                      pass_valid_bk;
  input  wire [IDX_W-1:0]          pass_idx_bk;
  input  wire                      pass_two_bk;

  // ---------------------------------------------------------------- commit and squash
  input  wire                      cmt_valid;
  input  wire [CRW_TAG_W-1:0]      cmt_tag;
  input  wire                      sq_valid;
  input  wire [CRW_TAG_W-1:0]      sq_from;

  // ---------------------------------------------------------------- forwarding
  input  wire                      fwd_valid_bk;
  input  wire [LD_WADDR_W-1:0]     fwd_waddr_bk;
  input  wire [LD_BYTES-1:0]       fwd_bmask_bk;
  input  wire [PTR_W-1:0]          fwd_tail_bk;
  output wire [LD_BYTES-1:0]       fwd_hit_bk;
  output wire [LD_BITS-1:0]        fwd_data_bk;
  output wire                      fwd_wait_bk;
  output wire [IDX_W-1:0]          fwd_wait_idx_bk;

  // ---------------------------------------------------------------- atomic at head
  output wire                      atom_req;
  output wire [CRW_TAG_W-1:0]      atom_tag;
  output wire [CRW_KIND_W-1:0]     atom_kind;
  input  wire                      atom_slot_is;

  // ---------------------------------------------------------------- store lane
  output wire [CRW_DW_WORDS-1:0]   st_valid_is;
  output wire                      st_atom_is;
  output wire [CRW_DWADDR_W-1:0]   st_dwaddr_is;
  output wire [DW_BITS-1:0]        st_wdata_is;
  output wire [CRW_DW_BYTES-1:0]   st_wmask_is;
  output wire [CRW_KIND_W-1:0]     st_kind_is;
  output wire [CRW_AMO_FN_W-1:0]   st_func_is;
  output wire                      st_full;
  output wire [CRW_DW_WORDS-1:0]   st_fill_is;
  output wire [CRW_DW_WORDS-1:0]   st_ripe_is;
  output wire [CRW_DW_WORDS-1:0]   st_freg_is;
  output wire [CRW_DW_WORDS-1:0]   st_wo_freg_is;
  output wire [CRW_DW_WORDS-1:0]   st_fwait_is;
  output wire [FREL_W-1:0]         st_frel_is;
  input  wire [CRW_DW_WORDS-1:0]   st_gnt_is;
  input  wire [CRW_DW_WORDS-1:0]   st_fgnt_is;
  input  wire                      st_held_is;

  // ---------------------------------------------------------------- second entry
  output wire [CRW_DW_WORDS-1:0]   nx_valid_is;
  output wire [CRW_DWADDR_W-1:0]   nx_dwaddr_is;
  output wire [DW_BITS-1:0]        nx_wdata_is;
  output wire [CRW_DW_BYTES-1:0]   nx_wmask_is;
  output wire [CRW_DW_WORDS-1:0]   nx_fill_is;
  output wire [CRW_DW_WORDS-1:0]   nx_freg_is;
  input  wire [CRW_DW_WORDS-1:0]   nx_gnt_is;

  // ---------------------------------------------------------------- fill-ahead candidates
  output wire [PF_HALVES-1:0]      pf_valid_is;
  output wire [PF_DWADDR_W-1:0]    pf_dwaddr_is;
  output wire [PF_HALVES-1:0]      pf_freg_is;
  input  wire [PF_HALVES-1:0]      pf_gnt_is;
  // verilog_format: on

  // ---------------------------------------------------------------- ordering bits
  // aq and rl act through the ordering unit. The buffer performs every atomic
  // in order at its head, so it has no use for them.
  wire                            unused_order_bits = alloc_aq_is | alloc_rl_is;

  // ============================================================================
  // State
  // ============================================================================

  // ---------------------------------------------------------------- pointers
  reg  [               PTR_W-1:0] head_ptr_q;
  reg  [               PTR_W-1:0] cmt_ptr_q;
  reg  [               PTR_W-1:0] tail_ptr_q;
  reg  [               IDX_W-1:0] last_idx_q;
  reg                             last_valid_q;
  reg  [               DEPTH-1:0] event_q;

  // ---------------------------------------------------------------- entry control
  reg  [               DEPTH-1:0] valid_q;
  reg  [               DEPTH-1:0] committed_q;
  reg  [               DEPTH-1:0] dv_q;
  reg  [               DEPTH-1:0] dead_q;
  reg  [               DEPTH-1:0] empty_q;
  reg  [  DEPTH*CRW_DW_WORDS-1:0] done_q;
  reg  [               DEPTH-1:0] chk_q;

  // ---------------------------------------------------------------- fill phases per slot half
  reg  [              HALVES-1:0] fdone_q;
  reg  [              HALVES-1:0] fripe_q;
  reg  [              HALVES-1:0] fown_q;
  reg  [              HALVES-1:0] freg_q;

  // ---------------------------------------------------------------- entry fields
  reg  [  DEPTH*CRW_DWADDR_W-1:0] dwaddr_q;
  reg  [      DEPTH*DW_BYTES-1:0] mask_q;
  reg  [     DEPTH*CRW_TAG_W-1:0] tag_q;
  reg  [    DEPTH*CRW_KIND_W-1:0] kind_q;
  reg  [  DEPTH*CRW_AMO_FN_W-1:0] func_q;
  reg  [DEPTH*CRW_BYTE_OFF_W-1:0] off_q;
  reg  [       DEPTH*DW_BITS-1:0] data_q;

  // ---------------------------------------------------------------- lane copies of the head and second
  wire [        CRW_AMO_FN_W-1:0] wo_head_func_q;
  wire [        CRW_DW_WORDS-1:0] lane_head_done_q;
  wire                            lane_head_live_q;
  wire                            lane_head_empty_q;
  wire                            lane_head_dv_q;
  wire [        CRW_DW_WORDS-1:0] lane_head_fdone_q;
  wire [        CRW_DW_WORDS-1:0] lane_head_fripe_q;
  wire [        CRW_DW_WORDS-1:0] lane_head_fown_q;
  wire [               DEPTH-1:0] lane_head_slot_q;
  wire [        CRW_DW_WORDS-1:0] lane_next_done_q;
  wire                            lane_next_ok_q;
  wire [        CRW_DW_WORDS-1:0] lane_next_fdone_q;
  wire [        CRW_DW_WORDS-1:0] lane_next_fripe_q;

  // ---------------------------------------------------------------- grants, merge and fill phases
  wire                            merge;
  wire                            second_leaves;
  wire [              HALVES-1:0] fill_gnt;
  wire [              HALVES-1:0] write_gnt;
  wire [              HALVES-1:0] fill_next_own;

  // ---------------------------------------------------------------- next state
  wire [               PTR_W-1:0] head_ptr_d;
  reg  [               PTR_W-1:0] cmt_ptr_d;
  reg  [               PTR_W-1:0] tail_ptr_d;
  wire [               IDX_W-1:0] last_idx_d;
  wire                            last_valid_d;
  wire [               DEPTH-1:0] event_d;
  wire [               DEPTH-1:0] valid_d;
  wire [               DEPTH-1:0] committed_d;
  reg  [               DEPTH-1:0] dv_d;
  reg  [               DEPTH-1:0] dead_d;
  wire [               DEPTH-1:0] empty_d;
  wire [  DEPTH*CRW_DW_WORDS-1:0] done_d;
  reg  [               DEPTH-1:0] chk_d;
  wire [              HALVES-1:0] fdone_d;
  wire [              HALVES-1:0] fripe_d;
  wire [              HALVES-1:0] fown_d;
  wire [              HALVES-1:0] freg_d;
  reg  [  DEPTH*CRW_DWADDR_W-1:0] dwaddr_d;
  wire [      DEPTH*DW_BYTES-1:0] mask_d;
  reg  [     DEPTH*CRW_TAG_W-1:0] tag_d;
  reg  [    DEPTH*CRW_KIND_W-1:0] kind_d;
  reg  [  DEPTH*CRW_AMO_FN_W-1:0] func_d;
  reg  [DEPTH*CRW_BYTE_OFF_W-1:0] off_d;
  wire [       DEPTH*DW_BITS-1:0] data_d;

  // ============================================================================
  // Helpers
  // ============================================================================

  // ---------------------------------------------------------------- lane alignment
  function automatic [DW_BITS-1:0] lane_data;
    input [CRW_XLEN-1:0] value;
    input [CRW_BYTE_OFF_W-1:0] offset;
    reg [CRW_XLEN-1:0] rotated;
    begin
      case (offset)
        2'd0:    rotated = value;
        2'd1:    rotated = {value[23:0], value[31:24]};
        2'd2:    rotated = {value[15:0], value[31:16]};
        default: rotated = {value[7:0], value[31:8]};
      endcase
      lane_data = {rotated, rotated};
    end
  endfunction

  // ---------------------------------------------------------------- tag order
  function automatic at_or_after;
    input [CRW_TAG_W-1:0] tag;
    input [CRW_TAG_W-1:0] from;
    reg [CRW_TAG_W-1:0] distance;
    begin
      distance    = tag - from;
      at_or_after = ~distance[CRW_TAG_W-1];
    end
  endfunction

  // ---------------------------------------------------------------- half empty flags
  function automatic [CRW_DW_WORDS-1:0] empty_halves;
    input [DW_BYTES-1:0] mask;
    begin
      empty_halves = {~|mask[DW_BYTES-1:HALF_BYTES], ~|mask[HALF_BYTES-1:0]};
    end
  endfunction

  // ============================================================================
  // Occupancy
  // ============================================================================

  wire [IDX_W-1:0] head_idx = head_ptr_q[IDX_W-1:0];
  wire [IDX_W-1:0] cmt_idx = cmt_ptr_q[IDX_W-1:0];
  wire [IDX_W-1:0] tail_idx = tail_ptr_q[IDX_W-1:0];
  wire [PTR_W-1:0] used_count = tail_ptr_q - head_ptr_q;

  assign stb_head_ptr = head_ptr_q;
  assign stb_tail_ptr = tail_ptr_q;
  assign alloc_idx_is = tail_idx;
  assign stb_room     = {used_count < NEAR_FULL, used_count < FULL_COUNT};
  assign stb_empty    = used_count == {PTR_W{1'b0}};
  assign st_full      = used_count == FULL_COUNT;
  assign stb_event    = event_q;

  // ---------------------------------------------------------------- atomic at head
  assign atom_tag     = tag_q[head_idx*CRW_TAG_W+:CRW_TAG_W];
  assign atom_kind    = st_kind_is;
  assign st_func_is   = wo_head_func_q;

  // ============================================================================
  // Fill window
  // ============================================================================

  // The window, the register choice and the FILL requests work on the head
  // slot one-hot and the slot state, so no adder on the head pointer lies
  // before the candidates' requests.
  wire [HALVES-1:0] own_now;
  wire [HALVES-1:0] freg_now;
  reg  [ DEPTH-1:0] committing;
  reg  [ DEPTH-1:0] squashed;
  reg  [ PTR_W-1:0] squash_count;
  reg  [ DEPTH-1:0] squash_kept;

  crw_stb_fill #(
      .DEPTH(DEPTH)
  ) u_fill (
      .head_slot   (lane_head_slot_q),
      .valid_q     (valid_q),
      .committed_q (committed_q),
      .dead_q      (dead_q),
      .empty_q     (empty_q),
      .chk_q       (chk_q),
      .kind_q      (kind_q),
      .mask_q      (mask_q),
      .dwaddr_q    (dwaddr_q),
      .done_q      (done_q),
      .fdone_q     (fdone_q),
      .fown_q      (fown_q),
      .freg_q      (freg_q),
      .squash_kept (squash_kept),
      .head_dwaddr (st_dwaddr_is),
      .head_fown   (lane_head_fown_q),
      .own_now     (own_now),
      .freg_now    (freg_now),
      .st_freg_is  (st_freg_is),
      .st_fwait_is (st_fwait_is),
      .st_frel_is  (st_frel_is),
      .pf_valid_is (pf_valid_is),
      .pf_dwaddr_is(pf_dwaddr_is),
      .pf_freg_is  (pf_freg_is)
  );

  // ============================================================================
  // Store data, commit and merge
  // ============================================================================

  // ---------------------------------------------------------------- store data
  reg [        DEPTH-1:0] sd_match;
  reg [DEPTH*DW_BITS-1:0] data_with_sd;

  always @(*) begin : store_data
    integer i;
    for (i = 0; i < DEPTH; i = i + 1) begin
      sd_match[i] = sd_valid & valid_q[i] & ~committed_q[i] & ~dv_q[i]
                    & (tag_q[i*CRW_TAG_W+:CRW_TAG_W] == sd_tag);
      data_with_sd[i*DW_BITS+:DW_BITS] = sd_match[i] ?
          lane_data(sd_data, off_q[i*CRW_BYTE_OFF_W+:CRW_BYTE_OFF_W]) : data_q[i*DW_BITS+:DW_BITS];
    end
  end

  wire alloc_sd = sd_valid & (sd_tag == alloc_tag_is) & (alloc_kind_is != CRW_KIND_LR);

  // ---------------------------------------------------------------- commit
  // A commit of an op whose check fails in the same cycle, or failed before,
  // is ignored. The entry stays dead and uncommitted so the squash that
  // follows the fault response can remove it.
  wire [IDX_W-1:0] kill_next_idx = kill_idx_bk + 1'b1;
  wire [IDX_W-1:0] pass_next_idx = pass_idx_bk + 1'b1;
  wire [DEPTH-1:0] kill_now      = kill_valid_bk
                                   ? (({{DEPTH - 1{1'b0}}, 1'b1} << kill_idx_bk)
                                      | ({{DEPTH - 1{1'b0}}, kill_two_bk} << kill_next_idx))
                                   : {DEPTH{1'b0}};
  wire [IDX_W-1:0] cmt_next_idx = cmt_idx + 1'b1;
  wire             cmt_first    = cmt_valid & valid_q[cmt_idx] & ~committed_q[cmt_idx]
                                  & ~dead_q[cmt_idx] & ~kill_now[cmt_idx]
                                  & (tag_q[cmt_idx*CRW_TAG_W+:CRW_TAG_W] == cmt_tag);
  wire             cmt_second   = cmt_first & valid_q[cmt_next_idx]
                                  & ~committed_q[cmt_next_idx]
                                  & (tag_q[cmt_next_idx*CRW_TAG_W+:CRW_TAG_W] == cmt_tag);

  // ---------------------------------------------------------------- merge
  // The target is the youngest committed slot holding bytes. Only merged slots
  // lie between it and the committing entry, so no atomic is crossed. A target
  // with a half granted now or earlier would lose the new bytes, and the
  // grants of this cycle are applied with the store lane.
  wire [DW_BYTES-1:0] last_mask = mask_q[last_idx_q*DW_BYTES+:DW_BYTES];
  wire [CRW_DW_WORDS-1:0] last_done = done_q[last_idx_q*CRW_DW_WORDS+:CRW_DW_WORDS];
  wire [CRW_DW_WORDS-1:0] last_granted = last_done & ~empty_halves(last_mask);
  wire                merge_ready  = cmt_first & last_valid_q
      & (kind_q[cmt_idx*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE)
      & (kind_q[last_idx_q*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE)
      & (dwaddr_q[cmt_idx*CRW_DWADDR_W+:CRW_DWADDR_W]
         == dwaddr_q[last_idx_q*CRW_DWADDR_W+:CRW_DWADDR_W])
      & ~|last_granted;

  wire [DW_BYTES-1:0] merge_mask = mask_q[cmt_idx*DW_BYTES+:DW_BYTES];
  wire [DW_BITS-1:0] merge_data = data_with_sd[cmt_idx*DW_BITS+:DW_BITS];
  wire [DW_BYTES-1:0] joined_mask = last_mask | merge_mask;

  reg [DW_BITS-1:0] joined_data;

  always @(*) begin : merge_bytes
    integer b;
    joined_data = data_q[last_idx_q*DW_BITS+:DW_BITS];
    for (b = 0; b < DW_BYTES; b = b + 1) begin
      if (merge_mask[b]) begin
        joined_data[b*8+:8] = merge_data[b*8+:8];
      end
    end
  end

  // ============================================================================
  // Squash
  // ============================================================================

  // Tags of uncommitted entries rise in program order, so the entries removed
  // form the young end of the buffer and the tail steps back by their count.

  wire alloc_squashed = sq_valid & at_or_after(alloc_tag_is, sq_from);
  wire [PTR_W-1:0] alloc_count = alloc_valid_is ? (alloc_two_is ? PTR_TWO : PTR_ONE) : {PTR_W{1'b0}};

  always @(*) begin : squash_select
    integer i;
    committing               = {DEPTH{1'b0}};
    committing[cmt_idx]      = cmt_first;
    committing[cmt_next_idx] = committing[cmt_next_idx] | cmt_second;
    squash_count             = {PTR_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      squashed[i] = sq_valid & valid_q[i] & ~committed_q[i] & ~committing[i] &
          at_or_after(tag_q[i*CRW_TAG_W+:CRW_TAG_W], sq_from);
      squash_count = squash_count + {{PTR_W - 1{1'b0}}, squashed[i]};
    end
    if (alloc_squashed) begin
      squash_count = squash_count + alloc_count;
    end
  end

  // The same squash without the check result of this cycle, for the FILL
  // requests and the releases. A slot that holds a register has passed its
  // check or is committed, so the two agree for every holder, and the
  // requests do not wait for the PMP check.
  wire cmt_first_kept  = cmt_valid & valid_q[cmt_idx] & ~committed_q[cmt_idx] & ~dead_q[cmt_idx]
                         & (tag_q[cmt_idx*CRW_TAG_W+:CRW_TAG_W] == cmt_tag);
  wire cmt_second_kept = cmt_first_kept & valid_q[cmt_next_idx] & ~committed_q[cmt_next_idx]
                         & (tag_q[cmt_next_idx*CRW_TAG_W+:CRW_TAG_W] == cmt_tag);

  always @(*) begin : squash_holders
    integer i;
    for (i = 0; i < DEPTH; i = i + 1) begin
      squash_kept[i] = sq_valid & valid_q[i] & ~committed_q[i]
                       & ~((i[IDX_W-1:0] == cmt_idx) & cmt_first_kept)
                       & ~((i[IDX_W-1:0] == cmt_next_idx) & cmt_second_kept)
                       & at_or_after(tag_q[i*CRW_TAG_W+:CRW_TAG_W], sq_from);
    end
  end

  // ---------------------------------------------------------------- one-hot slots
  wire [IDX_W-1:0] alloc_next_idx = tail_idx + 1'b1;
  wire [DEPTH-1:0] one_slot = {{DEPTH - 1{1'b0}}, 1'b1};
  wire [DEPTH-1:0] cmt_slot = one_slot << cmt_idx;
  wire [DEPTH-1:0] last_slot = one_slot << last_idx_q;
  wire [DEPTH-1:0] tail_slot = one_slot << tail_idx;
  wire [DEPTH-1:0] alloc_slot = {DEPTH{alloc_valid_is}}
                                & (tail_slot | ({DEPTH{alloc_two_is}} & (one_slot << alloc_next_idx)));

  // ============================================================================
  // Next state
  // ============================================================================

  // The state below is formed without the grants, the merge and the head
  // departure. The store lane applies those late terms, so that its copies
  // of the head and second can take them as a last step.
  reg [DEPTH-1:0] valid_pre;
  reg [DEPTH-1:0] committed_pre;
  reg [DEPTH-1:0] empty_pre;
  reg [HALVES-1:0] done_pre;
  reg [DEPTH*DW_BYTES-1:0] mask_pre;
  reg [DEPTH*DW_BITS-1:0] data_pre;
  reg [DEPTH-1:0] event_pre;

  always @(*) begin : next_state
    cmt_ptr_d     = cmt_ptr_q;
    tail_ptr_d    = tail_ptr_q;
    event_pre     = {DEPTH{1'b0}};
    valid_pre     = valid_q;
    committed_pre = committed_q;
    dv_d          = dv_q;
    dead_d        = dead_q;
    empty_pre     = empty_q;
    done_pre      = done_q;
    chk_d         = chk_q;
    dwaddr_d      = dwaddr_q;
    mask_pre      = mask_q;
    tag_d         = tag_q;
    kind_d        = kind_q;
    func_d        = func_q;
    off_d         = off_q;
    data_pre      = data_with_sd;

    // store data
    dv_d          = dv_q | sd_match;
    event_pre     = event_pre | sd_match;

    // kill after a failed check
    if (kill_valid_bk) begin
      dead_d[kill_idx_bk] = dead_q[kill_idx_bk] | (valid_q[kill_idx_bk]
                            & ~committed_q[kill_idx_bk]);
      event_pre[kill_idx_bk] = 1'b1;
      if (kill_two_bk) begin
        dead_d[kill_next_idx] = dead_q[kill_next_idx] | (valid_q[kill_next_idx]
                                & ~committed_q[kill_next_idx]);
        event_pre[kill_next_idx] = 1'b1;
      end
    end

    // check passed
    if (pass_valid_bk) begin
      chk_d[pass_idx_bk] = 1'b1;
      if (pass_two_bk) begin
        chk_d[pass_next_idx] = 1'b1;
      end
    end

    // commit
    committed_pre = committed_q | committing;
    cmt_ptr_d     = cmt_ptr_q + {{PTR_W - 1{1'b0}}, cmt_first} + {{PTR_W - 1{1'b0}}, cmt_second};

    // squash
    valid_pre     = valid_pre & ~squashed;
    event_pre     = event_pre | squashed;

    // allocation
    if (alloc_valid_is) begin
      valid_pre[tail_idx]                            = ~alloc_squashed;
      committed_pre[tail_idx]                        = 1'b0;
      dv_d[tail_idx]                                 = alloc_sd | (alloc_kind_is == CRW_KIND_LR);
      dead_d[tail_idx]                               = 1'b0;
      chk_d[tail_idx]                                = 1'b0;
      empty_pre[tail_idx]                            = 1'b0;
      done_pre[tail_idx*CRW_DW_WORDS+:CRW_DW_WORDS]  = empty_halves(alloc_mask0_is);
      dwaddr_d[tail_idx*CRW_DWADDR_W+:CRW_DWADDR_W]  = alloc_dwaddr_is;
      mask_pre[tail_idx*DW_BYTES+:DW_BYTES]          = alloc_mask0_is;
      tag_d[tail_idx*CRW_TAG_W+:CRW_TAG_W]           = alloc_tag_is;
      kind_d[tail_idx*CRW_KIND_W+:CRW_KIND_W]        = alloc_kind_is;
      func_d[tail_idx*CRW_AMO_FN_W+:CRW_AMO_FN_W]    = alloc_func_is;
      off_d[tail_idx*CRW_BYTE_OFF_W+:CRW_BYTE_OFF_W] = alloc_off_is;
      data_pre[tail_idx*DW_BITS+:DW_BITS]            = lane_data(sd_data, alloc_off_is);
      if (alloc_two_is) begin
        valid_pre[alloc_next_idx] = ~alloc_squashed;
        committed_pre[alloc_next_idx] = 1'b0;
        dv_d[alloc_next_idx] = alloc_sd | (alloc_kind_is == CRW_KIND_LR);
        dead_d[alloc_next_idx] = 1'b0;
        chk_d[alloc_next_idx] = 1'b0;
        empty_pre[alloc_next_idx] = 1'b0;
        done_pre[alloc_next_idx*CRW_DW_WORDS+:CRW_DW_WORDS] = empty_halves(alloc_mask1_is);
        dwaddr_d[alloc_next_idx*CRW_DWADDR_W+:CRW_DWADDR_W] = alloc_dwaddr_is + 1'b1;
        mask_pre[alloc_next_idx*DW_BYTES+:DW_BYTES] = alloc_mask1_is;
        tag_d[alloc_next_idx*CRW_TAG_W+:CRW_TAG_W] = alloc_tag_is;
        kind_d[alloc_next_idx*CRW_KIND_W+:CRW_KIND_W] = alloc_kind_is;
        func_d[alloc_next_idx*CRW_AMO_FN_W+:CRW_AMO_FN_W] = alloc_func_is;
        off_d[alloc_next_idx*CRW_BYTE_OFF_W+:CRW_BYTE_OFF_W] = alloc_off_is;
        data_pre[alloc_next_idx*DW_BITS+:DW_BITS] = lane_data(sd_data, alloc_off_is);
      end
    end
    tail_ptr_d = tail_ptr_q + alloc_count - squash_count;
  end

  // ============================================================================
  // Store lane
  // ============================================================================

  // The hand-over of a fill register to the offers is taken from a merge
  // condition without the grants and the check result of the cycle, because
  // a wrong guess only touches a half without a usable fill.
  wire merge_early = cmt_first_kept & last_valid_q
      & (kind_q[cmt_idx*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE)
      & (kind_q[last_idx_q*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE)
      & (dwaddr_q[cmt_idx*CRW_DWADDR_W+:CRW_DWADDR_W]
         == dwaddr_q[last_idx_q*CRW_DWADDR_W+:CRW_DWADDR_W]);

  crw_stb_lane #(
      .DEPTH(DEPTH)
  ) u_lane (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .atom_slot_is     (atom_slot_is),
      .st_held_is       (st_held_is),
      .st_gnt_is        (st_gnt_is),
      .st_fgnt_is       (st_fgnt_is),
      .nx_gnt_is        (nx_gnt_is),
      .pf_gnt_is        (pf_gnt_is),
      .pf_valid_is      (pf_valid_is),
      .head_ptr_q       (head_ptr_q),
      .cmt_idx          (cmt_idx),
      .last_idx_q       (last_idx_q),
      .last_valid_q     (last_valid_q),
      .valid_q          (valid_q),
      .committed_q      (committed_q),
      .empty_q          (empty_q),
      .fdone_q          (fdone_q),
      .freg_q           (freg_q),
      .own_now          (own_now),
      .freg_now         (freg_now),
      .squashed         (squashed),
      .valid_pre        (valid_pre),
      .committed_pre    (committed_pre),
      .empty_pre        (empty_pre),
      .done_pre         (done_pre),
      .mask_pre         (mask_pre),
      .data_pre         (data_pre),
      .event_pre        (event_pre),
      .dead_d           (dead_d),
      .dv_d             (dv_d),
      .kind_d           (kind_d),
      .func_d           (func_d),
      .dwaddr_d         (dwaddr_d),
      .cmt_first        (cmt_first),
      .cmt_second       (cmt_second),
      .merge_ready      (merge_ready),
      .merge_early      (merge_early),
      .cmt_slot         (cmt_slot),
      .last_slot        (last_slot),
      .alloc_slot       (alloc_slot),
      .joined_mask      (joined_mask),
      .joined_data      (joined_data),
      .atom_req         (atom_req),
      .st_valid_is      (st_valid_is),
      .st_atom_is       (st_atom_is),
      .st_dwaddr_is     (st_dwaddr_is),
      .st_wdata_is      (st_wdata_is),
      .st_wmask_is      (st_wmask_is),
      .st_kind_is       (st_kind_is),
      .st_fill_is       (st_fill_is),
      .st_ripe_is       (st_ripe_is),
      .st_wo_freg_is    (st_wo_freg_is),
      .nx_valid_is      (nx_valid_is),
      .nx_dwaddr_is     (nx_dwaddr_is),
      .nx_wdata_is      (nx_wdata_is),
      .nx_wmask_is      (nx_wmask_is),
      .nx_fill_is       (nx_fill_is),
      .nx_freg_is       (nx_freg_is),
      .merge            (merge),
      .second_leaves    (second_leaves),
      .head_ptr_d       (head_ptr_d),
      .last_idx_d       (last_idx_d),
      .last_valid_d     (last_valid_d),
      .event_d          (event_d),
      .valid_d          (valid_d),
      .committed_d      (committed_d),
      .empty_d          (empty_d),
      .done_d           (done_d),
      .mask_d           (mask_d),
      .data_d           (data_d),
      .fdone_d          (fdone_d),
      .fripe_d          (fripe_d),
      .fown_d           (fown_d),
      .freg_d           (freg_d),
      .fill_gnt         (fill_gnt),
      .write_gnt        (write_gnt),
      .fill_next_own    (fill_next_own),
      .wo_head_func_q   (wo_head_func_q),
      .lane_head_done_q (lane_head_done_q),
      .lane_head_live_q (lane_head_live_q),
      .lane_head_empty_q(lane_head_empty_q),
      .lane_head_dv_q   (lane_head_dv_q),
      .lane_head_fdone_q(lane_head_fdone_q),
      .lane_head_fripe_q(lane_head_fripe_q),
      .lane_head_fown_q (lane_head_fown_q),
      .lane_head_slot_q (lane_head_slot_q),
      .lane_next_done_q (lane_next_done_q),
      .lane_next_ok_q   (lane_next_ok_q),
      .lane_next_fdone_q(lane_next_fdone_q),
      .lane_next_fripe_q(lane_next_fripe_q)
  );

  // ---------------------------------------------------------------- registers
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ptr_q   <= {PTR_W{1'b0}};
      cmt_ptr_q    <= {PTR_W{1'b0}};
      tail_ptr_q   <= {PTR_W{1'b0}};
      last_idx_q   <= {IDX_W{1'b0}};
      last_valid_q <= 1'b0;
      event_q      <= {DEPTH{1'b0}};
      valid_q      <= {DEPTH{1'b0}};
      committed_q  <= {DEPTH{1'b0}};
      dv_q         <= {DEPTH{1'b0}};
      dead_q       <= {DEPTH{1'b0}};
      empty_q      <= {DEPTH{1'b0}};
      done_q       <= {DEPTH * CRW_DW_WORDS{1'b0}};
      chk_q        <= {DEPTH{1'b0}};
      fdone_q      <= {HALVES{1'b0}};
      fripe_q      <= {HALVES{1'b0}};
      fown_q       <= {HALVES{1'b0}};
      freg_q       <= {HALVES{1'b0}};
      dwaddr_q     <= {DEPTH * CRW_DWADDR_W{1'b0}};
      mask_q       <= {DEPTH * DW_BYTES{1'b0}};
      tag_q        <= {DEPTH * CRW_TAG_W{1'b0}};
      kind_q       <= {DEPTH * CRW_KIND_W{1'b0}};
      func_q       <= {DEPTH * CRW_AMO_FN_W{1'b0}};
      off_q        <= {DEPTH * CRW_BYTE_OFF_W{1'b0}};
    end else begin
      head_ptr_q   <= head_ptr_d;
      cmt_ptr_q    <= cmt_ptr_d;
      tail_ptr_q   <= tail_ptr_d;
      last_idx_q   <= last_idx_d;
      last_valid_q <= last_valid_d;
      event_q      <= event_d;
      valid_q      <= valid_d;
      committed_q  <= committed_d;
      dv_q         <= dv_d;
      dead_q       <= dead_d;
      empty_q      <= empty_d;
      done_q       <= done_d;
      chk_q        <= chk_d;
      fdone_q      <= fdone_d;
      fripe_q      <= fripe_d;
      fown_q       <= fown_d;
      freg_q       <= freg_d;
      dwaddr_q     <= dwaddr_d;
      mask_q       <= mask_d;
      tag_q        <= tag_d;
      kind_q       <= kind_d;
      func_q       <= func_d;
      off_q        <= off_d;
    end
  end

  // Store bytes carry no reset because every byte is qualified by its mask.
  always @(posedge clk) begin
    data_q <= data_d;
  end

  // ============================================================================
  // Forwarding
  // ============================================================================

  reg [         DEPTH-1:0] ent_fwd;
  reg [         DEPTH-1:0] ent_wait;
  reg [DEPTH*DW_BYTES-1:0] ent_view;

  always @(*) begin : forward_sources
    integer i;
    reg     is_store;
    for (i = 0; i < DEPTH; i = i + 1) begin
      is_store = kind_q[i*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE;
      ent_fwd[i] = valid_q[i] & ~dead_q[i] & ~empty_q[i] & dv_q[i] & is_store;
      ent_wait[i] = valid_q[i] & ~dead_q[i] & ~empty_q[i] & (~dv_q[i] | ~is_store);
      ent_view[i*DW_BYTES+:DW_BYTES] = mask_q[i*DW_BYTES+:DW_BYTES]
          & {{HALF_BYTES{~done_q[i*CRW_DW_WORDS+1]}}, {HALF_BYTES{~done_q[i*CRW_DW_WORDS]}}};
    end
  end

  crw_stb_fwd #(
      .DEPTH(DEPTH)
  ) u_fwd (
      .head_ptr       (head_ptr_q),
      .ent_fwd        (ent_fwd),
      .ent_wait       (ent_wait),
      .ent_dwaddr     (dwaddr_q),
      .ent_mask       (mask_q),
      .ent_view       (ent_view),
      .ent_data       (data_q),
      .fwd_valid_bk   (fwd_valid_bk),
      .fwd_waddr_bk   (fwd_waddr_bk),
      .fwd_bmask_bk   (fwd_bmask_bk),
      .fwd_tail_bk    (fwd_tail_bk),
      .fwd_hit_bk     (fwd_hit_bk),
      .fwd_data_bk    (fwd_data_bk),
      .fwd_wait_bk    (fwd_wait_bk),
      .fwd_wait_idx_bk(fwd_wait_idx_bk)
  );

endmodule
