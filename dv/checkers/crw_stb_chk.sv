// ============================================================================
// crw_stb_chk.sv : Store-buffer pointer and handshake assertions
// ============================================================================

module crw_stb_chk (
    clk,
    rst_ni,
    alloc_valid_is,
    alloc_two_is,
    alloc_idx_is,
    alloc_tag_is,
    alloc_kind_is,
    alloc_dwaddr_is,
    alloc_mask0_is,
    stb_head_ptr,
    stb_tail_ptr,
    stb_room,
    stb_empty,
    sd_valid,
    sd_tag,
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
    fwd_bmask_bk,
    fwd_tail_bk,
    fwd_hit_bk,
    fwd_wait_bk,
    atom_req,
    atom_slot_is,
    st_valid_is,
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
    nx_freg_is,
    nx_gnt_is,
    pf_valid_is,
    pf_dwaddr_is,
    pf_freg_is,
    pf_gnt_is,
    cmt_ptr_q,
    last_idx_q,
    valid_q,
    committed_q,
    dv_q,
    dead_q,
    empty_q,
    done_q,
    dwaddr_q,
    mask_q,
    data_q,
    func_q,
    tag_q,
    kind_q,
    chk_q,
    fdone_q,
    fripe_q,
    fown_q,
    freg_q,
    own_now,
    freg_now,
    squashed,
    merge,
    fill_gnt,
    write_gnt,
    fill_next_own,
    lane_head_done_q,
    lane_head_live_q,
    lane_head_empty_q,
    lane_head_dv_q,
    lane_head_fdone_q,
    lane_head_fripe_q,
    lane_head_fown_q,
    lane_head_slot_q,
    lane_next_done_q,
    lane_next_ok_q,
    lane_next_fdone_q,
    lane_next_fripe_q
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  localparam int DEPTH = CRW_STB_DEPTH;
  localparam int IDX_W = CRW_STB_IDX_W;
  localparam int PTR_W = CRW_STB_PTR_W;
  localparam int HALF  = CRW_DW_BYTES / 2;
  localparam int PF    = CRW_PF_DEPTH;

  input logic                              clk;
  input logic                              rst_ni;

  // ---------------------------------------------------------------- ports
  input logic                              alloc_valid_is;
  input logic                              alloc_two_is;
  input logic [IDX_W-1:0]                  alloc_idx_is;
  input logic [CRW_TAG_W-1:0]              alloc_tag_is;
  input logic [CRW_KIND_W-1:0]             alloc_kind_is;
  input logic [CRW_DWADDR_W-1:0]           alloc_dwaddr_is;
  input logic [CRW_DW_BYTES-1:0]           alloc_mask0_is;
  input logic [PTR_W-1:0]                  stb_head_ptr;
  input logic [PTR_W-1:0]                  stb_tail_ptr;
  input logic [1:0]                        stb_room;
  input logic                              stb_empty;
  input logic                              sd_valid;
  input logic [CRW_TAG_W-1:0]              sd_tag;
  input logic                              kill_valid_bk;
  input logic [IDX_W-1:0]                  kill_idx_bk;
  input logic                              kill_two_bk;
  input logic                              pass_valid_bk;
  input logic [IDX_W-1:0]                  pass_idx_bk;
  input logic                              pass_two_bk;
  input logic                              cmt_valid;
  input logic [CRW_TAG_W-1:0]              cmt_tag;
  input logic                              sq_valid;
  input logic [CRW_TAG_W-1:0]              sq_from;
  input logic                              fwd_valid_bk;
  input logic [2*CRW_WORD_BYTES-1:0]       fwd_bmask_bk;
  input logic [PTR_W-1:0]                  fwd_tail_bk;
  input logic [2*CRW_WORD_BYTES-1:0]       fwd_hit_bk;
  input logic                              fwd_wait_bk;
  input logic                              atom_req;
  input logic                              atom_slot_is;
  input logic [1:0]                        st_valid_is;
  input logic [CRW_DWADDR_W-1:0]           st_dwaddr_is;
  input logic [2*CRW_XLEN-1:0]             st_wdata_is;
  input logic [CRW_DW_BYTES-1:0]           st_wmask_is;
  input logic [CRW_KIND_W-1:0]             st_kind_is;
  input logic [CRW_AMO_FN_W-1:0]           st_func_is;
  input logic                              st_full;
  input logic [1:0]                        st_fill_is;
  input logic [1:0]                        st_ripe_is;
  input logic [1:0]                        st_freg_is;
  input logic [1:0]                        st_wo_freg_is;
  input logic [1:0]                        st_fwait_is;
  input logic [2*CRW_NUM_BANKS-1:0]        st_frel_is;
  input logic [1:0]                        st_gnt_is;
  input logic [1:0]                        st_fgnt_is;
  input logic                              st_held_is;
  input logic [1:0]                        nx_valid_is;
  input logic [CRW_DWADDR_W-1:0]           nx_dwaddr_is;
  input logic [2*CRW_XLEN-1:0]             nx_wdata_is;
  input logic [CRW_DW_BYTES-1:0]           nx_wmask_is;
  input logic [1:0]                        nx_freg_is;
  input logic [1:0]                        nx_gnt_is;
  input logic [PF*2-1:0]                   pf_valid_is;
  input logic [PF*CRW_DWADDR_W-1:0]        pf_dwaddr_is;
  input logic [PF*2-1:0]                   pf_freg_is;
  input logic [PF*2-1:0]                   pf_gnt_is;

  // ---------------------------------------------------------------- internal state
  input logic [PTR_W-1:0]                  cmt_ptr_q;
  input logic [IDX_W-1:0]                  last_idx_q;
  input logic [DEPTH-1:0]                  valid_q;
  input logic [DEPTH-1:0]                  committed_q;
  input logic [DEPTH-1:0]                  dv_q;
  input logic [DEPTH-1:0]                  dead_q;
  input logic [DEPTH-1:0]                  empty_q;
  input logic [2*DEPTH-1:0]                done_q;
  input logic [DEPTH*CRW_DWADDR_W-1:0]     dwaddr_q;
  input logic [DEPTH*CRW_DW_BYTES-1:0]     mask_q;
  input logic [DEPTH*2*CRW_XLEN-1:0]       data_q;
  input logic [DEPTH*CRW_AMO_FN_W-1:0]     func_q;
  input logic [DEPTH*CRW_TAG_W-1:0]        tag_q;
  input logic [DEPTH*CRW_KIND_W-1:0]       kind_q;
  input logic [DEPTH-1:0]                  chk_q;
  input logic [2*DEPTH-1:0]                fdone_q;
  input logic [2*DEPTH-1:0]                fripe_q;
  input logic [2*DEPTH-1:0]                fown_q;
  input logic [2*DEPTH-1:0]                freg_q;
  input logic [2*DEPTH-1:0]                own_now;
  input logic [2*DEPTH-1:0]                freg_now;
  input logic [DEPTH-1:0]                  squashed;
  input logic                              merge;
  input logic [2*DEPTH-1:0]                fill_gnt;
  input logic [2*DEPTH-1:0]                write_gnt;
  input logic [2*DEPTH-1:0]                fill_next_own;

  // ---------------------------------------------------------------- lane request copies
  input logic [1:0]                        lane_head_done_q;
  input logic                              lane_head_live_q;
  input logic                              lane_head_empty_q;
  input logic                              lane_head_dv_q;
  input logic [1:0]                        lane_head_fdone_q;
  input logic [1:0]                        lane_head_fripe_q;
  input logic [1:0]                        lane_head_fown_q;
  input logic [DEPTH-1:0]                  lane_head_slot_q;
  input logic [1:0]                        lane_next_done_q;
  input logic                              lane_next_ok_q;
  input logic [1:0]                        lane_next_fdone_q;
  input logic [1:0]                        lane_next_fripe_q;

  `include "crw_chk_reset.svh"

  // ---------------------------------------------------------------- derived
  function automatic logic [DEPTH-1:0] span(input logic [PTR_W-1:0] from,
                                            input logic [PTR_W-1:0] upto);

    logic [PTR_W-1:0] count;
    logic [IDX_W-1:0] age;
    count = upto - from;
    for (int i = 0; i < DEPTH; i++) begin
      age     = IDX_W'(i) - from[IDX_W-1:0];
      span[i] = {1'b0, age} < count;
    end
  endfunction

  int unsigned      used;
  int unsigned      committed_count;
  int unsigned      load_older;
  logic [IDX_W-1:0] head_idx;
  logic [IDX_W-1:0] cmt_idx;
  logic [IDX_W-1:0] cmt_next;
  logic [1:0]       head_done;
  logic             lane_store;
  logic             lane_busy;

  assign used            = int'(PTR_W'(stb_tail_ptr - stb_head_ptr));
  assign committed_count = int'(PTR_W'(cmt_ptr_q - stb_head_ptr));
  assign load_older      = int'(PTR_W'(fwd_tail_bk - stb_head_ptr));
  assign head_idx        = stb_head_ptr[IDX_W-1:0];
  assign cmt_idx         = cmt_ptr_q[IDX_W-1:0];
  assign cmt_next        = cmt_idx + 1'b1;
  assign head_done       = done_q[head_idx*2+:2];
  assign lane_store      = st_kind_is == CRW_KIND_STORE;
  assign lane_busy       = |st_valid_is;

  // ---------------------------------------------------------------- split stores
  // Stores over a 64-bit boundary, by the slot of their upper write: the
  // 32-bit words of the lower write not yet granted, and the slot that carries
  // the lower write, which a merge at commit moves to an older slot. Slots are
  // used rather than tags, because a committed entry may share its tag with a
  // younger request after a squash. Once the lower write is granted its slot
  // may be taken again, so the record no longer follows that slot.
  logic [1:0]              lane_grant;
  logic [DEPTH-1:0]        upper_q;
  logic [CRW_DWADDR_W-1:0] upper_lower_dw_q [DEPTH];
  logic [1:0]              upper_left_q     [DEPTH];
  logic [IDX_W-1:0]        upper_host_q     [DEPTH];
  logic [IDX_W-1:0]        alloc_upper_idx;

  function automatic logic [1:0] halves(input logic [CRW_DW_BYTES-1:0] mask);
    return {|mask[HALF+:HALF], |mask[0+:HALF]};
  endfunction

  assign lane_grant      = st_gnt_is & st_valid_is;
  assign alloc_upper_idx = alloc_idx_is + 1'b1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= '0;
    end else begin
      for (int u = 0; u < DEPTH; u++) begin
        if (upper_q[u] && lane_store && head_idx == upper_host_q[u]
            && st_dwaddr_is == upper_lower_dw_q[u]) begin
          upper_left_q[u] <= upper_left_q[u] & ~lane_grant;
        end
        if (upper_q[u] && IDX_W'(head_idx + 1'b1) == upper_host_q[u]
            && nx_dwaddr_is == upper_lower_dw_q[u]) begin
          upper_left_q[u] <= upper_left_q[u] & ~(nx_gnt_is & nx_valid_is);
        end
        if (upper_q[u] && upper_left_q[u] != 2'b00 && merge && upper_host_q[u] == cmt_idx) begin
          upper_host_q[u] <= last_idx_q;
          upper_left_q[u] <= upper_left_q[u]
                             | halves(mask_q[last_idx_q*CRW_DW_BYTES+:CRW_DW_BYTES]);
        end
      end
      if (alloc_valid_is) begin
        upper_q[alloc_idx_is] <= 1'b0;
        if (alloc_two_is) begin
          upper_q[alloc_upper_idx]          <= alloc_kind_is == CRW_KIND_STORE;
          upper_lower_dw_q[alloc_upper_idx] <= alloc_dwaddr_is;
          upper_left_q[alloc_upper_idx]     <= halves(alloc_mask0_is);
          upper_host_q[alloc_upper_idx]     <= alloc_idx_is;
        end
      end
    end
  end

  // The reset also disables every assertion, which Verilator reports as a
  // synchronous use of an asynchronous net.
  /* verilator lint_off SYNCASYNCNET */
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_ni !== 1'b1 || !reset_seen);

  // ---------------------------------------------------------------- pointers
  a_ptr_order: assert property (
      used <= DEPTH && committed_count <= used)
    else $error("head, commit and tail pointers out of order");

  a_valid_span: assert property (
      valid_q == span(stb_head_ptr, stb_tail_ptr))
    else $error("slot valid bits differ from the head-to-tail span");

  a_committed_span: assert property (
      committed_q == span(stb_head_ptr, cmt_ptr_q))
    else $error("committed bits differ from the head-to-commit span");

  a_commit_forward: assert property (
      int'(PTR_W'(cmt_ptr_q - $past(cmt_ptr_q))) <= 2)
    else $error("commit pointer moved back or too far");

  a_head_forward: assert property (
      int'(PTR_W'(stb_head_ptr - $past(stb_head_ptr))) <= $past(committed_count))
    else $error("head passed an uncommitted slot");

  // ---------------------------------------------------------------- occupancy flags
  a_room: assert property (
      stb_room == {used <= DEPTH - 2, used <= DEPTH - 1}
      && stb_empty == (used == 0) && st_full == (used == DEPTH))
    else $error("room, empty or full flag wrong");

  a_alloc_room: assert property (
      alloc_valid_is |-> (alloc_two_is ? stb_room[1] : stb_room[0]))
    else $error("allocation without room");

  a_alloc_idx: assert property (
      alloc_idx_is == stb_tail_ptr[IDX_W-1:0])
    else $error("allocation index is not the tail");

  // ---------------------------------------------------------------- entry invariants
  a_dead_uncommitted: assert property (
      (dead_q & committed_q) == '0)
    else $error("committed slot marked dead");

  a_empty_committed: assert property (
      (empty_q & valid_q & ~committed_q) == '0)
    else $error("merged slot outside the committed region");

  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    a_empty_mask: assert property (
        valid_q[i] && empty_q[i] |-> mask_q[i*CRW_DW_BYTES+:CRW_DW_BYTES] == '0)
      else $error("merged slot %0d still holds bytes", i);

    a_bytes_kept: assert property (
        valid_q[i] && !empty_q[i] |-> mask_q[i*CRW_DW_BYTES+:CRW_DW_BYTES] != '0)
      else $error("live slot %0d lost its bytes", i);

    a_blank_half_done: assert property (
        valid_q[i] |-> (done_q[i*2] || mask_q[i*CRW_DW_BYTES+:HALF] != '0)
                    && (done_q[i*2+1] || mask_q[i*CRW_DW_BYTES+HALF+:HALF] != '0))
      else $error("half of slot %0d has no bytes but is not done", i);

    a_spec_not_granted: assert property (
        valid_q[i] && !committed_q[i]
        |-> done_q[i*2] == (mask_q[i*CRW_DW_BYTES+:HALF] == '0)
         && done_q[i*2+1] == (mask_q[i*CRW_DW_BYTES+HALF+:HALF] == '0))
      else $error("uncommitted slot %0d has a granted half", i);

    a_commit_has_data: assert property (
        valid_q[i] && committed_q[i] |-> dv_q[i])
      else $error("committed slot %0d without data", i);
  end

  // ---------------------------------------------------------------- commit, kill, squash
  // A commit of an op whose check failed, before or in this cycle, is ignored.
  logic cmt_ignored;

  assign cmt_ignored = valid_q[cmt_idx] && !committed_q[cmt_idx]
                       && (dead_q[cmt_idx] || (kill_valid_bk && kill_idx_bk == cmt_idx));

  a_commit_ignored: assert property (
      cmt_valid && cmt_ignored |=> cmt_ptr_q == $past(cmt_ptr_q))
    else $error("commit of a failed op moved the commit pointer");

  a_commit_in_order: assert property (
      cmt_valid && !cmt_ignored
      |-> valid_q[cmt_idx] && !committed_q[cmt_idx] && !dead_q[cmt_idx]
       && tag_q[cmt_idx*CRW_TAG_W+:CRW_TAG_W] == cmt_tag
       && (dv_q[cmt_idx] || (sd_valid && sd_tag == cmt_tag)))
    else $error("commit does not name the oldest uncommitted slot with data");

  a_commit_both: assert property (
      cmt_valid && !cmt_ignored && valid_q[cmt_next] && !committed_q[cmt_next]
      && tag_q[cmt_next*CRW_TAG_W+:CRW_TAG_W] == cmt_tag
      |=> PTR_W'(cmt_ptr_q - $past(cmt_ptr_q)) == 2)
    else $error("second slot of a split store left uncommitted");

  a_kill_target: assert property (
      kill_valid_bk
      |-> valid_q[kill_idx_bk] && !committed_q[kill_idx_bk]
       && (!kill_two_bk || (valid_q[IDX_W'(kill_idx_bk + 1)]
                            && !committed_q[IDX_W'(kill_idx_bk + 1)])))
    else $error("kill of a free or committed slot");

  a_squash_keeps_committed: assert property (
      sq_valid |=> used >= committed_count)
    else $error("squash removed a committed slot");

  // The squashed-from tag may belong to an LR or AMO that is committed and has
  // already answered and left, so the squash is checked slot by slot.
  function automatic logic at_or_after(input logic [CRW_TAG_W-1:0] tag,
                                       input logic [CRW_TAG_W-1:0] from);
    logic [CRW_TAG_W-1:0] distance;
    distance = tag - from;
    return ~distance[CRW_TAG_W-1];
  endfunction

  for (genvar i = 0; i < DEPTH; i++) begin : g_squash
    a_squash_removes: assert property (
        sq_valid |=> !(valid_q[i] && !committed_q[i]
                       && at_or_after(tag_q[i*CRW_TAG_W+:CRW_TAG_W], $past(sq_from))))
      else $error("slot %0d at or after the squashed tag survived the squash", i);

    a_squash_spares_older: assert property (
        sq_valid && valid_q[i] && !committed_q[i]
        && !at_or_after(tag_q[i*CRW_TAG_W+:CRW_TAG_W], sq_from)
        |=> valid_q[i])
      else $error("squash removed slot %0d, which is older than the squashed tag", i);
  end

  // ---------------------------------------------------------------- store lane
  a_grant_presented: assert property (
      (st_gnt_is & ~st_valid_is) == '0)
    else $error("grant of a half not presented");

  a_lane_head: assert property (
      lane_busy
      |-> valid_q[head_idx] && committed_q[head_idx] && dv_q[head_idx]
       && !dead_q[head_idx] && !empty_q[head_idx]
       && (st_valid_is & head_done) == '0)
    else $error("store lane presents a slot that may not drain");

  a_lane_atomic: assert property (
      lane_busy && !lane_store |-> atom_slot_is && $onehot(st_valid_is))
    else $error("atomic on the store lane without its slot");

  a_slot_needs_req: assert property (
      atom_slot_is |-> atom_req)
    else $error("atomic slot given without a request");

  for (genvar e = 0; e < 2; e++) begin : g_half
    a_half_once: assert property (
        st_valid_is[e] && st_gnt_is[e] && lane_store
        |=> !(st_valid_is[e] && stb_head_ptr == $past(stb_head_ptr)))
      else $error("half %0d presented again after its grant", e);
  end

  // A presented half stays until its grant. An SC or AMO is on the lane only
  // while it has the issue slot, and it stops asking for the slot only when
  // a guard holds it.
  for (genvar e = 0; e < 2; e++) begin : g_stay
    a_lane_stays: assert property (
        st_valid_is[e] && !st_gnt_is[e]
        |=> st_valid_is[e] || (!lane_store && !atom_slot_is))
      else $error("half %0d left the store lane before its grant", e);
  end

  a_atom_stays: assert property (
      atom_req && lane_grant == 2'b00 |=> atom_req || st_held_is)
    else $error("atomic at the head stopped asking for the slot without a hold");

  a_lane_stable: assert property (
      (st_valid_is & ~st_gnt_is) != 2'b00
      |=> $stable(st_dwaddr_is) && $stable(st_kind_is) && $stable(st_func_is))
    else $error("store lane address or kind changed before the grant");

  a_lane_bytes: assert property (
      (st_valid_is & ~st_gnt_is) != 2'b00 && !(merge && last_idx_q == head_idx)
      |=> $stable(st_wdata_is) && $stable(st_wmask_is))
    else $error("store lane bytes changed before the grant without a merge");

  // The upper write of a store over a 64-bit boundary is granted only after
  // the lower write has been granted in every word.
  a_split_order: assert property (
      lane_store && lane_grant != 2'b00 && upper_q[head_idx]
      |-> upper_left_q[head_idx] == 2'b00)
    else $error("upper write of a split store in slot %0d granted before its lower write", head_idx);

  a_drain_frees: assert property (
      lane_busy && lane_store && (st_valid_is & ~st_gnt_is) == '0
      |=> stb_head_ptr != $past(stb_head_ptr))
    else $error("drained slot not freed");

  a_atomic_frees: assert property (
      |(st_valid_is & st_gnt_is) && !lane_store
      |=> stb_head_ptr != $past(stb_head_ptr))
    else $error("granted atomic not freed");

  a_lane_progress: assert property (
      valid_q[head_idx] && committed_q[head_idx] && dv_q[head_idx] && !empty_q[head_idx]
      && kind_q[head_idx*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE
      |-> lane_busy)
    else $error("committed store at the head not presented");

  // ---------------------------------------------------------------- fill-ahead candidates
  // Candidate c is the slot head + 1 + c. It may ask for a FILL only for a
  // partial half, once its whole op passed the BK-stage checks, while it is
  // not dead or squashed, holds a fill register now and has no fill yet, and
  // only when every slot from head + 1 up to it is a merged slot or such a
  // plain store. In the cycle in which it takes the register, no other half
  // of its bank may hold a fill in that register.
  logic [IDX_W-1:0] pf_slot [PF];
  logic [PF-1:0]    pf_run;
  logic [PF-1:0]    pf_any;
  logic [1:0]       pf_partial [PF];
  logic [1:0]       pf_taken_busy [PF];

  always_comb begin
    logic run;
    run = 1'b1;
    for (int c = 0; c < PF; c++) begin
      pf_slot[c] = head_idx + IDX_W'(c + 1);
      run        = run && valid_q[pf_slot[c]]
                   && (empty_q[pf_slot[c]]
                       || (!dead_q[pf_slot[c]] && (chk_q[pf_slot[c]] || committed_q[pf_slot[c]])
                           && kind_q[pf_slot[c]*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE));
      pf_run[c]  = run && !empty_q[pf_slot[c]];
      pf_any[c]  = |pf_valid_is[c*2+:2];
      for (int e = 0; e < 2; e++) begin
        pf_taken_busy[c][e] = 1'b0;
        for (int i = 0; i < DEPTH; i++) begin
          if (IDX_W'(i) != pf_slot[c] && fdone_q[i*2+e] && freg_q[i*2+e] == freg_now[pf_slot[c]*2+e]
              && dwaddr_q[i*CRW_DWADDR_W+:CRW_BANK_W-1]
                 == dwaddr_q[pf_slot[c]*CRW_DWADDR_W+:CRW_BANK_W-1])
            pf_taken_busy[c][e] = 1'b1;
        end
      end
      for (int e = 0; e < 2; e++) begin
        logic [HALF-1:0] m;
        m = mask_q[pf_slot[c]*CRW_DW_BYTES+e*HALF+:HALF];
        pf_partial[c][e] = m != '0 && m != '1;
      end
    end
  end

  for (genvar c = 0; c < PF; c++) begin : g_pf
    for (genvar e = 0; e < 2; e++) begin : g_half
      a_pf_legal: assert property (
          pf_valid_is[c*2+e]
          |-> pf_run[c] && pf_partial[c][e] && !done_q[pf_slot[c]*2+e]
           && !fdone_q[pf_slot[c]*2+e] && own_now[pf_slot[c]*2+e]
           && (fown_q[pf_slot[c]*2+e] || !pf_taken_busy[c][e])
           && !squashed[pf_slot[c]])
        else $error("candidate %0d half %0d asks for a fill it may not take", c, e);

      a_pf_register: assert property (
          pf_valid_is[c*2+e]
          |-> pf_freg_is[c*2+e] == freg_now[pf_slot[c]*2+e]
           && (!fown_q[pf_slot[c]*2+e] || pf_freg_is[c*2+e] == freg_q[pf_slot[c]*2+e]))
        else $error("candidate %0d half %0d names another register than its own", c, e);

      a_pf_gnt: assert property (
          pf_gnt_is[c*2+e] |-> pf_valid_is[c*2+e])
        else $error("fill grant of candidate %0d half %0d without a request", c, e);
    end

    a_pf_slot: assert property (
        pf_any[c]
        |-> pf_dwaddr_is[c*CRW_DWADDR_W+:CRW_DWADDR_W]
            == dwaddr_q[pf_slot[c]*CRW_DWADDR_W+:CRW_DWADDR_W])
      else $error("candidate %0d is not slot head + %0d", c, c + 1);
  end

  // A failed op never fills, since the fill could load a write-back and count
  // an error for an access that faults.
  a_pass_not_killed: assert property (
      !(pass_valid_bk && kill_valid_bk))
    else $error("op reported as passed and failed in one cycle");

  for (genvar i = 0; i < DEPTH; i++) begin : g_fill
    a_fill_no_dead: assert property (
        fdone_q[i*2+:2] != 2'b00 |-> valid_q[i] && !dead_q[i] && (chk_q[i] || committed_q[i]))
      else $error("slot %0d holds a fill without a passed check", i);

    a_fill_owned: assert property (
        (fdone_q[i*2+:2] & ~fown_q[i*2+:2]) == 2'b00 && (fripe_q[i*2+:2] & ~fdone_q[i*2+:2]) == 2'b00)
      else $error("slot %0d has a fill phase without its register", i);

    for (genvar e = 0; e < 2; e++) begin : g_half
      a_fill_ripe: assert property (
          fdone_q[i*2+e] && !fripe_q[i*2+e] |=> !(fdone_q[i*2+e] && !fripe_q[i*2+e]))
        else $error("fill of slot %0d half %0d not ripe two cycles after its grant", i, e);
    end
  end

  // ---------------------------------------------------------------- fill registers per slot
  // Two slot halves of one bank never hold the same register, neither in the
  // state nor in the choice made for this cycle, and a bank has at most two
  // holders.
  function automatic logic [CRW_BANK_W-1:0] half_bank(input int i);
    return {dwaddr_q[(i/2)*CRW_DWADDR_W+:CRW_BANK_W-1], 1'(i % 2)};
  endfunction

  logic [DEPTH*2-1:0] held_pair_clash;
  logic [DEPTH*2-1:0] now_pair_clash;
  int unsigned        holders [8];

  always_comb begin
    held_pair_clash = '0;
    now_pair_clash  = '0;
    for (int b = 0; b < 8; b++) holders[b] = 0;
    for (int i = 0; i < DEPTH * 2; i++) begin
      if (own_now[i]) holders[half_bank(i)]++;
      for (int j = 0; j < DEPTH * 2; j++) begin
        if (i != j && i % 2 == j % 2 && half_bank(i) == half_bank(j)) begin
          if (fown_q[i] && fown_q[j] && valid_q[i/2] && valid_q[j/2] && freg_q[i] == freg_q[j])
            held_pair_clash[i] = 1'b1;
          if (own_now[i] && own_now[j] && freg_now[i] == freg_now[j])
            now_pair_clash[i] = 1'b1;
        end
      end
    end
  end

  a_freg_unique_held: assert property (held_pair_clash == '0)
    else $error("two slots hold the same fill register at one bank");

  a_freg_unique_now: assert property (now_pair_clash == '0)
    else $error("two slots are given the same fill register at one bank");

  for (genvar b = 0; b < 8; b++) begin : g_bank
    a_two_holders: assert property (holders[b] <= 2)
      else $error("more than two holders of the fill registers at bank %0d", b);
  end

  a_head_owns: assert property (
      lane_busy && lane_store |-> (st_valid_is & (st_fill_is | st_ripe_is) & ~own_now[head_idx*2+:2]) == '0)
    else $error("head half with a fill phase lost its register");

  // ---------------------------------------------------------------- second entry
  // The second is the slot after a plain store at the head, offered only
  // while the head has one half left, and written only with that half.
  logic [IDX_W-1:0] second_idx;
  logic [1:0]       nx_grant;
  logic [1:0]       head_left;

  assign second_idx = head_idx + 1'b1;
  assign nx_grant   = nx_gnt_is & nx_valid_is;
  assign head_left  = st_valid_is & ~st_gnt_is;

  a_nx_slot: assert property (
      nx_valid_is != 2'b00
      |-> lane_store && $onehot(st_valid_is) && valid_q[second_idx] && committed_q[second_idx]
       && dv_q[second_idx] && !dead_q[second_idx] && !empty_q[second_idx]
       && kind_q[second_idx*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE
       && (nx_valid_is & done_q[second_idx*2+:2]) == '0
       && nx_dwaddr_is == dwaddr_q[second_idx*CRW_DWADDR_W+:CRW_DWADDR_W])
    else $error("second entry offered while it may not drain");

  a_nx_with_head: assert property (
      nx_gnt_is != 2'b00 |-> (nx_gnt_is & ~nx_valid_is) == '0 && lane_grant != 2'b00 && head_left == 2'b00)
    else $error("second entry granted without the last half of the head");

  a_nx_frees: assert property (
      nx_grant != 2'b00 && (nx_grant | done_q[second_idx*2+:2]) == 2'b11
      |=> PTR_W'(stb_head_ptr - $past(stb_head_ptr)) >= 2)
    else $error("head and written second entry not both freed");

  a_nx_becomes_head: assert property (
      nx_grant != 2'b00 && (nx_grant | done_q[second_idx*2+:2]) != 2'b11
      |=> stb_head_ptr == PTR_W'($past(stb_head_ptr) + 1) && (st_valid_is & $past(nx_grant)) == '0)
    else $error("second entry with a half left did not become the head with that half done");
  // ---------------------------------------------------------------- write offers
  // The offer registers hold the fields of the slots at the head and after
  // it, bytes compared under their mask. Bytes whose store data has not
  // arrived are unknown in both and compare as such.
  function automatic logic [2*CRW_XLEN-1:0] byte_bits(input logic [CRW_DW_BYTES-1:0] mask);
    for (int b = 0; b < CRW_DW_BYTES; b++) byte_bits[b*8+:8] = {8{mask[b]}};
  endfunction

  // The register index of the offer may lag for a half that took a new
  // register in the cycle before, which has no usable fill yet.
  a_offer_head: assert property (
      st_wmask_is == mask_q[head_idx*CRW_DW_BYTES+:CRW_DW_BYTES]
      && st_func_is == func_q[head_idx*CRW_AMO_FN_W+:CRW_AMO_FN_W]
      && (fripe_q[head_idx*2+:2] & (st_wo_freg_is ^ freg_q[head_idx*2+:2])) == '0
      && (st_wdata_is & byte_bits(st_wmask_is))
         === (data_q[head_idx*2*CRW_XLEN+:2*CRW_XLEN] & byte_bits(st_wmask_is)))
    else $error("head write offer differs from the head slot");

  a_offer_second: assert property (
      nx_wmask_is == mask_q[second_idx*CRW_DW_BYTES+:CRW_DW_BYTES]
      && (fripe_q[second_idx*2+:2] & (nx_freg_is ^ freg_q[second_idx*2+:2])) == '0
      && (nx_wdata_is & byte_bits(nx_wmask_is))
         === (data_q[second_idx*2*CRW_XLEN+:2*CRW_XLEN] & byte_bits(nx_wmask_is)))
    else $error("second write offer differs from the slot after the head");

  // ---------------------------------------------------------------- lane request copies
  // The request state of the lane is kept in copies of the slots at the
  // head and after it, which must equal those slots in every cycle.
  a_copy_head_done: assert property (lane_head_done_q == done_q[head_idx*2+:2])
    else $error("head done copy differs from slot %0d", head_idx);

  a_copy_head_live: assert property (
      lane_head_live_q == (valid_q[head_idx] && committed_q[head_idx] && !dead_q[head_idx]))
    else $error("head live copy differs from slot %0d", head_idx);

  a_copy_head_empty: assert property (lane_head_empty_q == empty_q[head_idx])
    else $error("head empty copy differs from slot %0d", head_idx);

  a_copy_head_dv: assert property (lane_head_dv_q == dv_q[head_idx])
    else $error("head data copy differs from slot %0d", head_idx);

  a_copy_head_fdone: assert property (lane_head_fdone_q == fdone_q[head_idx*2+:2])
    else $error("head fill copy differs from slot %0d", head_idx);

  a_copy_head_fripe: assert property (lane_head_fripe_q == fripe_q[head_idx*2+:2])
    else $error("head ripe copy differs from slot %0d", head_idx);

  a_copy_head_fown: assert property (lane_head_fown_q == fown_q[head_idx*2+:2])
    else $error("head owner copy differs from slot %0d", head_idx);

  a_copy_head_slot: assert property (lane_head_slot_q == DEPTH'(1) << head_idx)
    else $error("head slot copy does not name slot %0d", head_idx);

  a_copy_next_done: assert property (lane_next_done_q == done_q[second_idx*2+:2])
    else $error("second done copy differs from slot %0d", second_idx);

  a_copy_next_ok: assert property (
      lane_next_ok_q == (valid_q[second_idx] && committed_q[second_idx] && !dead_q[second_idx]
                         && !empty_q[second_idx] && dv_q[second_idx]
                         && kind_q[second_idx*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE))
    else $error("second ready copy differs from slot %0d", second_idx);

  a_copy_next_fdone: assert property (lane_next_fdone_q == fdone_q[second_idx*2+:2])
    else $error("second fill copy differs from slot %0d", second_idx);

  a_copy_next_fripe: assert property (lane_next_fripe_q == fripe_q[second_idx*2+:2])
    else $error("second ripe copy differs from slot %0d", second_idx);

  // The lane names the register of the window's choice for every head half
  // that asks for a FILL or holds a fill.
  for (genvar e = 0; e < 2; e++) begin : g_head_freg
    a_head_freg_choice: assert property (
        (st_fill_is[e] || (st_valid_is[e]
                           && (st_kind_is == CRW_KIND_AMO
                               || (lane_store && st_wmask_is[e*HALF+:HALF] != '1))))
        |-> st_freg_is[e] == freg_now[head_idx*2+e])
      else $error("head half %0d names register %0d, the window chose %0d", e,
                  $sampled(st_freg_is[e]), $sampled(freg_now[head_idx*2+e]));
  end

  // A usable head fill merges over the register it is granted with.
  a_offer_freg: assert property (
      (st_ripe_is & (st_wo_freg_is ^ st_freg_is)) == '0)
    else $error("filled head half offers another register than its own");

  // No half is granted a FILL in the cycle it gives up its register, since
  // a release drops only the load of a FILL from the cycle before. Every
  // filled register given up without its write is released in that cycle,
  // at the bank and index of the holder, and no other.
  logic [2*DEPTH-1:0]         kept;
  logic [2*DEPTH-1:0]         handed;
  logic [2*DEPTH-1:0]         given_up;
  logic [2*CRW_NUM_BANKS-1:0] release_ref;

  always_comb begin
    for (int i = 0; i < 2 * DEPTH; i++)
      kept[i] = (fdone_q[i] || fill_gnt[i]) && own_now[i] && !write_gnt[i] && !squashed[i/2];
    handed = '0;
    for (int e = 0; e < 2; e++)
      handed[cmt_idx*2+e] = merge && kept[cmt_idx*2+e] && !kept[last_idx_q*2+e];
    given_up    = ~fill_next_own & ~write_gnt & ~handed;
    release_ref = '0;
    for (int i = 0; i < 2 * DEPTH; i++)
      if (fdone_q[i] && given_up[i])
        release_ref[{dwaddr_q[(i/2)*CRW_DWADDR_W+:CRW_BANK_W-1], 1'(i % 2), freg_q[i]}] = 1'b1;
  end

  a_fill_kept: assert property ((fill_gnt & given_up) == '0)
    else $error("FILL granted to a half that gives up its register");

  a_release: assert property (st_frel_is == release_ref)
    else $error("release %b, registers given up %b", st_frel_is, release_ref);

  // A candidate FILL never goes to a register released in the same cycle.
  for (genvar c = 0; c < PF; c++) begin : g_pf_free
    for (genvar e = 0; e < 2; e++) begin : g_half
      a_pf_not_released: assert property (
          pf_gnt_is[c*2+e] && pf_valid_is[c*2+e]
          |-> !st_frel_is[{dwaddr_q[pf_slot[c]*CRW_DWADDR_W+:CRW_BANK_W-1], 1'(e), pf_freg_is[c*2+e]}])
        else $error("candidate %0d half %0d is granted a FILL into a register released now", c, e);
    end
  end

  c_release: cover property (st_frel_is != '0);

  // ---------------------------------------------------------------- forwarding
  a_fwd_range: assert property (
      fwd_valid_bk
      |-> load_older <= used)
    else $error("load tail outside the live buffer");

  a_fwd_quiet: assert property (
      !fwd_valid_bk |-> fwd_hit_bk == '0 && !fwd_wait_bk)
    else $error("forwarding result without a lookup");

  a_fwd_bytes: assert property (
      (fwd_hit_bk & ~fwd_bmask_bk) == '0)
    else $error("forwarded byte the load does not read");

  // ---------------------------------------------------------------- cover points
  c_merge: cover property (merge);

  c_merge_run: cover property (
      merge ##1 merge ##1 merge);

  c_split_drain: cover property (
      lane_store && st_valid_is == 2'b11 && st_gnt_is == 2'b01
      ##1 st_gnt_is == 2'b10);

  c_commit_and_squash: cover property (
      cmt_valid && sq_valid);

  c_squash_dead: cover property (
      sq_valid && (dead_q & valid_q) != '0);

  c_full: cover property (
      st_full ##1 lane_busy);

  c_fwd_wait: cover property (
      fwd_wait_bk);

  // Without AMO spacing an AMO may follow the grant of the previous one at once.
  c_pf_all: cover property (
      &pf_any);

  c_pf_after_atomic: cover property (
      pf_any[0] && kind_q[head_idx*CRW_KIND_W+:CRW_KIND_W] != CRW_KIND_STORE);

  c_pair_written: cover property (
      nx_grant != 2'b00);

  c_pair_both_freed: cover property (
      nx_grant != 2'b00 && (nx_grant | done_q[second_idx*2+:2]) == 2'b11);

  c_pair_second_left: cover property (
      nx_grant != 2'b00 && (nx_grant | done_q[second_idx*2+:2]) != 2'b11);

  // Candidate filled before commit, fill handed over by a merging store,
  // youngest holder giving up its register, squashed candidate with a register
  logic [DEPTH-1:0] fill_before_commit;
  logic             handover;
  logic             gave_up;
  logic             squash_holder;

  always_comb begin
    fill_before_commit = '0;
    for (int c = 0; c < PF; c++) begin
      if (|(pf_gnt_is[c*2+:2] & pf_valid_is[c*2+:2]) && !committed_q[pf_slot[c]])
        fill_before_commit[pf_slot[c]] = 1'b1;
    end
    handover = merge && ((fdone_q[cmt_idx*2+:2] & ~fdone_q[last_idx_q*2+:2]) != 2'b00);
    gave_up  = 1'b0;
    for (int i = 0; i < DEPTH * 2; i++) begin
      if (fown_q[i] && !own_now[i] && valid_q[i/2] && !done_q[i] && !squashed[i/2])
        gave_up = 1'b1;
    end
    squash_holder = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (squashed[i] && fown_q[i*2+:2] != 2'b00) squash_holder = 1'b1;
    end
  end

  c_fill_before_commit: cover property (fill_before_commit != '0);
  c_fill_handover:      cover property (handover);
  c_youngest_gives_up:  cover property (gave_up);
  c_squash_holder:      cover property (squash_holder);

  c_amo_follows_amo: cover property (
      lane_busy && !lane_store && st_kind_is == CRW_KIND_AMO && (st_gnt_is & st_valid_is) != 2'b00
      ##[1:2] lane_busy && st_kind_is == CRW_KIND_AMO);

endmodule

bind crw_stb crw_stb_chk u_stb_chk (.*);
