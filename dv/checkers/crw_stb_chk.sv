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
    st_gnt_is,
    st_held_is,
    pf_valid_is,
    pf_dwaddr_is,
    pf_wmask_is,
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
    tag_q,
    kind_q,
    merge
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
  input logic [1:0]                        st_gnt_is;
  input logic                              st_held_is;
  input logic [PF*2-1:0]                   pf_valid_is;
  input logic [PF*CRW_DWADDR_W-1:0]        pf_dwaddr_is;
  input logic [PF*CRW_DW_BYTES-1:0]        pf_wmask_is;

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
  input logic [DEPTH*CRW_TAG_W-1:0]        tag_q;
  input logic [DEPTH*CRW_KIND_W-1:0]       kind_q;
  input logic                              merge;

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
  // Candidate c is the slot head + 1 + c. It may be offered only when every
  // slot from head + 1 up to it is a committed plain store with bytes, and
  // then it must be offered in every half that has bytes.
  logic [IDX_W-1:0] pf_slot [PF];
  logic [PF-1:0]    pf_run;
  logic [PF-1:0]    pf_any;

  always_comb begin
    logic run;
    run = 1'b1;
    for (int c = 0; c < PF; c++) begin
      pf_slot[c] = head_idx + IDX_W'(c + 1);
      run        = run && valid_q[pf_slot[c]] && committed_q[pf_slot[c]] && !dead_q[pf_slot[c]]
                   && !empty_q[pf_slot[c]]
                   && kind_q[pf_slot[c]*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE;
      pf_run[c]  = run;
      pf_any[c]  = |pf_valid_is[c*2+:2];
    end
  end

  for (genvar c = 0; c < PF; c++) begin : g_pf
    a_pf_plain: assert property (
        pf_any[c]
        |-> pf_run[c]
         && (pf_valid_is[c*2+:2] & ~halves(mask_q[pf_slot[c]*CRW_DW_BYTES+:CRW_DW_BYTES])) == '0)
      else $error("candidate %0d offers a half that is not a committed plain store half with bytes", c);

    a_pf_offered: assert property (
        pf_run[c] |-> pf_valid_is[c*2+:2] == halves(mask_q[pf_slot[c]*CRW_DW_BYTES+:CRW_DW_BYTES]))
      else $error("candidate %0d not offered in every half with bytes", c);

    a_pf_slot: assert property (
        pf_any[c]
        |-> pf_dwaddr_is[c*CRW_DWADDR_W+:CRW_DWADDR_W]
            == dwaddr_q[pf_slot[c]*CRW_DWADDR_W+:CRW_DWADDR_W]
         && pf_wmask_is[c*CRW_DW_BYTES+:CRW_DW_BYTES]
            == mask_q[pf_slot[c]*CRW_DW_BYTES+:CRW_DW_BYTES]
         && (c == 0 || pf_any[c-1]))
      else $error("candidate %0d is not slot head + %0d or follows a gap", c, c + 1);

    // The crossbar keeps a fill phase per candidate, so a candidate must keep
    // its word and halves until the head moves.
    a_pf_stays: assert property (
        pf_any[c] |=> stb_head_ptr != $past(stb_head_ptr)
                   || (pf_dwaddr_is[c*CRW_DWADDR_W+:CRW_DWADDR_W]
                       == $past(pf_dwaddr_is[c*CRW_DWADDR_W+:CRW_DWADDR_W])
                       && ($past(pf_valid_is[c*2+:2]) & ~pf_valid_is[c*2+:2]) == '0))
      else $error("candidate %0d changed word or dropped a half while the head stayed", c);

    // When the head leaves, it leaves by one slot, and every candidate moves
    // down by one: candidate 0 to the head, candidate c to candidate c - 1.
    if (c == 0) begin : g_head
      a_pf_next_head: assert property (
          pf_any[0] |=> stb_head_ptr == $past(stb_head_ptr)
                     || (stb_head_ptr == PTR_W'($past(stb_head_ptr) + 1)
                         && st_dwaddr_is == $past(pf_dwaddr_is[0+:CRW_DWADDR_W])
                         && ($past(pf_valid_is[0+:2]) & ~st_valid_is) == '0))
        else $error("head left, but candidate 0 did not become the head");
    end else begin : g_shift
      a_pf_shift: assert property (
          pf_any[c] |=> stb_head_ptr == $past(stb_head_ptr)
                     || (pf_dwaddr_is[(c-1)*CRW_DWADDR_W+:CRW_DWADDR_W]
                         == $past(pf_dwaddr_is[c*CRW_DWADDR_W+:CRW_DWADDR_W])
                         && ($past(pf_valid_is[c*2+:2]) & ~pf_valid_is[(c-1)*2+:2]) == '0))
        else $error("head left, but candidate %0d did not become candidate %0d", c, c - 1);
    end
  end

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

  c_pf_head_leaves: cover property (
      pf_any[0] ##1 stb_head_ptr != $past(stb_head_ptr));

  c_pf_after_atomic: cover property (
      pf_any[0] && kind_q[head_idx*CRW_KIND_W+:CRW_KIND_W] != CRW_KIND_STORE);

  c_amo_follows_amo: cover property (
      lane_busy && !lane_store && st_kind_is == CRW_KIND_AMO && (st_gnt_is & st_valid_is) != 2'b00
      ##[1:2] lane_busy && st_kind_is == CRW_KIND_AMO);

endmodule

bind crw_stb crw_stb_chk u_stb_chk (.*);
