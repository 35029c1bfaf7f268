// ============================================================================
// crw_stb_lane.v : Store-buffer store lane and next state after the grants
// ============================================================================

module crw_stb_lane (
    clk,
    rst_ni,
    atom_slot_is,
    st_held_is,
    st_gnt_is,
    st_fgnt_is,
    nx_gnt_is,
    pf_gnt_is,
    pf_valid_is,
    head_ptr_q,
    cmt_idx,
    last_idx_q,
    last_valid_q,
    valid_q,
    committed_q,
    empty_q,
    fdone_q,
    freg_q,
    own_now,
    freg_now,
    squashed,
    valid_pre,
    committed_pre,
    empty_pre,
    done_pre,
    mask_pre,
    data_pre,
    event_pre,
    dead_d,
    dv_d,
    kind_d,
    func_d,
    dwaddr_d,
    cmt_first,
    cmt_second,
    merge_ready,
    merge_early,
    cmt_slot,
    last_slot,
    alloc_slot,
    joined_mask,
    joined_data,
    atom_req,
    st_valid_is,
    st_atom_is,
    st_dwaddr_is,
    st_wdata_is,
    st_wmask_is,
    st_kind_is,
    st_fill_is,
    st_ripe_is,
    st_wo_freg_is,
    nx_valid_is,
    nx_dwaddr_is,
    nx_wdata_is,
    nx_wmask_is,
    nx_fill_is,
    nx_freg_is,
    merge,
    second_leaves,
    head_ptr_d,
    last_idx_d,
    last_valid_d,
    event_d,
    valid_d,
    committed_d,
    empty_d,
    done_d,
    mask_d,
    data_d,
    fdone_d,
    fripe_d,
    fown_d,
    freg_d,
    fill_gnt,
    write_gnt,
    fill_next_own,
    wo_head_func_q,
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

  // ---------------------------------------------------------------- sizes
  parameter integer DEPTH = CRW_STB_DEPTH;

  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer PTR_W = IDX_W + 1;
  localparam integer DW_BYTES = CRW_DW_BYTES;
  localparam integer DW_BITS = 8 * CRW_DW_BYTES;
  localparam integer HALF_BYTES = CRW_DW_BYTES / CRW_DW_WORDS;
  localparam integer HALVES = DEPTH * CRW_DW_WORDS;
  localparam integer PF_HALVES = CRW_PF_DEPTH * CRW_DW_WORDS;
  localparam integer ONE = 1;
  localparam integer TWO = 2;

  localparam [PTR_W-1:0] PTR_ONE = ONE[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_TWO = TWO[PTR_W-1:0];

  // verilog_format: off
  input  wire                          clk;
  input  wire                          rst_ni;

  // ---------------------------------------------------------------- lane inputs
  input  wire                          atom_slot_is;
  input  wire                          st_held_is;
  input  wire [CRW_DW_WORDS-1:0]       st_gnt_is;
  input  wire [CRW_DW_WORDS-1:0]       st_fgnt_is;
  input  wire [CRW_DW_WORDS-1:0]       nx_gnt_is;
  input  wire [PF_HALVES-1:0]          pf_gnt_is;
  input  wire [PF_HALVES-1:0]          pf_valid_is;

  // ---------------------------------------------------------------- slot state
  input  wire [PTR_W-1:0]              head_ptr_q;
  input  wire [IDX_W-1:0]              cmt_idx;
  input  wire [IDX_W-1:0]              last_idx_q;
  input  wire                          last_valid_q;
  input  wire [DEPTH-1:0]              valid_q;
  input  wire [DEPTH-1:0]              committed_q;
  input  wire [DEPTH-1:0]              empty_q;
  input  wire [HALVES-1:0]             fdone_q;
  input  wire [HALVES-1:0]             freg_q;
  input  wire [HALVES-1:0]             own_now;
  input  wire [HALVES-1:0]             freg_now;
  input  wire [DEPTH-1:0]              squashed;

  // ---------------------------------------------------------------- next state before the late terms
  input  wire [DEPTH-1:0]              valid_pre;
  input  wire [DEPTH-1:0]              committed_pre;
  input  wire [DEPTH-1:0]              empty_pre;
  input  wire [HALVES-1:0]             done_pre;
  input  wire [DEPTH*DW_BYTES-1:0]     mask_pre;
  input  wire [DEPTH*DW_BITS-1:0]      data_pre;
  input  wire [DEPTH-1:0]              event_pre;
  input  wire [DEPTH-1:0]              dead_d;
  input  wire [DEPTH-1:0]              dv_d;
  input  wire [DEPTH*CRW_KIND_W-1:0]   kind_d;
  input  wire [DEPTH*CRW_AMO_FN_W-1:0] func_d;
  input  wire [DEPTH*CRW_DWADDR_W-1:0] dwaddr_d;

  // ---------------------------------------------------------------- commit and merge
  input  wire                          cmt_first;
  input  wire                          cmt_second;
  input  wire                          merge_ready;
  input  wire                          merge_early;
  input  wire [DEPTH-1:0]              cmt_slot;
  input  wire [DEPTH-1:0]              last_slot;
  input  wire [DEPTH-1:0]              alloc_slot;
  input  wire [DW_BYTES-1:0]           joined_mask;
  input  wire [DW_BITS-1:0]            joined_data;

  // ---------------------------------------------------------------- store lane
  output wire                          atom_req;
  output wire [CRW_DW_WORDS-1:0]       st_valid_is;
  output wire                          st_atom_is;
  output wire [CRW_DWADDR_W-1:0]       st_dwaddr_is;
  output wire [DW_BITS-1:0]            st_wdata_is;
  output wire [DW_BYTES-1:0]           st_wmask_is;
  output wire [CRW_KIND_W-1:0]         st_kind_is;
  output wire [CRW_DW_WORDS-1:0]       st_fill_is;
  output wire [CRW_DW_WORDS-1:0]       st_ripe_is;
  output wire [CRW_DW_WORDS-1:0]       st_wo_freg_is;
  output wire [CRW_DW_WORDS-1:0]       nx_valid_is;
  output wire [CRW_DWADDR_W-1:0]       nx_dwaddr_is;
  output wire [DW_BITS-1:0]            nx_wdata_is;
  output wire [DW_BYTES-1:0]           nx_wmask_is;
  output wire [CRW_DW_WORDS-1:0]       nx_fill_is;
  output wire [CRW_DW_WORDS-1:0]       nx_freg_is;

  // ---------------------------------------------------------------- next state after the late terms
  output wire                          merge;
  output wire                          second_leaves;
  output reg  [PTR_W-1:0]              head_ptr_d;
  output reg  [IDX_W-1:0]              last_idx_d;
  output reg                           last_valid_d;
  output reg  [DEPTH-1:0]              event_d;
  output reg  [DEPTH-1:0]              valid_d;
  output reg  [DEPTH-1:0]              committed_d;
  output reg  [DEPTH-1:0]              empty_d;
  output reg  [HALVES-1:0]             done_d;
  output reg  [DEPTH*DW_BYTES-1:0]     mask_d;
  output reg  [DEPTH*DW_BITS-1:0]      data_d;
  output reg  [HALVES-1:0]             fdone_d;
  output reg  [HALVES-1:0]             fripe_d;
  output reg  [HALVES-1:0]             fown_d;
  output reg  [HALVES-1:0]             freg_d;
  output reg  [HALVES-1:0]             fill_gnt;
  output reg  [HALVES-1:0]             write_gnt;
  output reg  [HALVES-1:0]             fill_next_own;

  // ---------------------------------------------------------------- lane copies
  output reg  [CRW_AMO_FN_W-1:0]       wo_head_func_q;
  output reg  [CRW_DW_WORDS-1:0]       lane_head_done_q;
  output reg                           lane_head_live_q;
  output reg                           lane_head_empty_q;
  output reg                           lane_head_dv_q;
  output reg  [CRW_DW_WORDS-1:0]       lane_head_fdone_q;
  output reg  [CRW_DW_WORDS-1:0]       lane_head_fripe_q;
  output reg  [CRW_DW_WORDS-1:0]       lane_head_fown_q;
  output reg  [DEPTH-1:0]              lane_head_slot_q;
  output reg  [CRW_DW_WORDS-1:0]       lane_next_done_q;
  output reg                           lane_next_ok_q;
  output reg  [CRW_DW_WORDS-1:0]       lane_next_fdone_q;
  output reg  [CRW_DW_WORDS-1:0]       lane_next_fripe_q;
  // verilog_format: on

  // ---------------------------------------------------------------- offer registers
  reg [     DW_BITS-1:0] wo_head_data_q;
  reg [    DW_BYTES-1:0] wo_head_mask_q;
  reg [CRW_DW_WORDS-1:0] wo_head_freg_q;
  reg [     DW_BITS-1:0] wo_next_data_q;
  reg [    DW_BYTES-1:0] wo_next_mask_q;
  reg [CRW_DW_WORDS-1:0] wo_next_freg_q;
  reg [CRW_DWADDR_W-1:0] lane_head_dwaddr_q;
  reg [  CRW_KIND_W-1:0] lane_head_kind_q;
  reg [CRW_DWADDR_W-1:0] lane_next_dwaddr_q;

  // ---------------------------------------------------------------- half empty and partial flags
  function automatic [CRW_DW_WORDS-1:0] empty_halves;
    input [DW_BYTES-1:0] mask;
    begin
      empty_halves = {~|mask[DW_BYTES-1:HALF_BYTES], ~|mask[HALF_BYTES-1:0]};
    end
  endfunction

  function automatic [CRW_DW_WORDS-1:0] partial_halves;
    input [DW_BYTES-1:0] mask;
    begin
      partial_halves = ~empty_halves(mask) &
          {~&mask[DW_BYTES-1:HALF_BYTES], ~&mask[HALF_BYTES-1:0]};
    end
  endfunction

  // ============================================================================
  // Head entry and store lane
  // ============================================================================

  wire [CRW_KIND_W-1:0] head_kind = lane_head_kind_q;
  wire [CRW_DW_WORDS-1:0] head_done = lane_head_done_q;
  wire head_live = lane_head_live_q;
  wire head_empty = head_live & lane_head_empty_q;
  wire head_store = head_live & ~lane_head_empty_q & lane_head_dv_q & (head_kind == CRW_KIND_STORE);
  wire head_atom = head_live & lane_head_dv_q & (head_kind != CRW_KIND_STORE);
  wire head_held = st_held_is & (head_kind != CRW_KIND_LR);

  assign atom_req = head_atom & ~head_held;

  // The lane fields follow the head entry in every cycle, valid or not, so the
  // crossbar can find a guard hold without looking at st_valid_is. Address,
  // kind, the write offer and the state bits of the request come from copies
  // of the head slot, because the banks arbitrate on them and merge and
  // encode the offer before the grant is known. Only the grant, the hold and
  // the atomic slot act on the request within the cycle.
  assign st_valid_is   = ~head_done & {CRW_DW_WORDS{head_store | (head_atom & atom_slot_is)}};
  assign st_dwaddr_is  = lane_head_dwaddr_q;
  assign st_wdata_is   = wo_head_data_q;
  assign st_wmask_is   = wo_head_mask_q;
  assign st_kind_is    = head_kind;
  assign st_wo_freg_is = wo_head_freg_q;
  assign st_fill_is    = lane_head_fdone_q;
  assign st_ripe_is    = lane_head_fripe_q;

  // A ready SC or AMO stays off the lane while it is held or waits for its
  // slot. The guards must still count it as a waiting write, or an LR of the
  // guard's own hart arms again over it.
  assign st_atom_is = head_atom;

  // ---------------------------------------------------------------- second entry
  // The second is offered only while the head has one half left and that
  // half can take its writing grant, so a grant of the head at its bank ends
  // the head and the pair is written in program order.
  // Both pair halves need a fill only as partial store halves, so their fill
  // kinds are taken from the offer masks. The head kind only matters for a
  // store head, and the second is a store whenever it is offered.
  wire [CRW_DW_WORDS-1:0] head_partial = partial_halves(wo_head_mask_q);
  wire [CRW_DW_WORDS-1:0] next_partial = partial_halves(wo_next_mask_q);
  wire [CRW_DW_WORDS-1:0] head_ready = (st_fill_is & st_ripe_is) | (~st_fill_is & ~head_partial);
  wire [CRW_DW_WORDS-1:0] head_left = ~head_done;
  wire head_one = head_left[0] ^ head_left[1];
  wire pair_ok = head_store & head_one & |(head_left & head_ready) & (DEPTH > 1) & lane_next_ok_q;

  wire [CRW_DW_WORDS-1:0] nx_done = lane_next_done_q;
  wire [CRW_DW_WORDS-1:0] nx_fdone = lane_next_fdone_q;
  wire [CRW_DW_WORDS-1:0] nx_ready = (nx_fdone & lane_next_fripe_q) | (~nx_fdone & ~next_partial);

  assign nx_valid_is  = {CRW_DW_WORDS{pair_ok}} & ~nx_done & nx_ready;
  assign nx_dwaddr_is = lane_next_dwaddr_q;
  assign nx_wdata_is  = wo_next_data_q;
  assign nx_wmask_is  = wo_next_mask_q;
  assign nx_fill_is   = nx_fdone;
  assign nx_freg_is   = wo_next_freg_q;

  // ---------------------------------------------------------------- head release
  wire [CRW_DW_WORDS-1:0] lane_grant = st_gnt_is & st_valid_is;
  wire [CRW_DW_WORDS-1:0] nx_grant = nx_gnt_is & nx_valid_is;
  wire                    drain_done = head_store & (&(head_done | lane_grant));
  wire                    atom_done = head_atom & (|lane_grant);
  wire                    head_leaves = head_empty | drain_done | atom_done;
  assign second_leaves = (|nx_grant) & (&(nx_done | nx_grant));

  // ---------------------------------------------------------------- merge
  // A target with a half granted in this cycle would lose the new bytes.
  wire [DEPTH-1:0] second_slot = {lane_head_slot_q[DEPTH-2:0], lane_head_slot_q[DEPTH-1]};
  wire             last_busy = (|(last_slot & lane_head_slot_q) & (|lane_grant))
                               | (|(last_slot & second_slot) & (|nx_grant));

  assign merge = merge_ready & ~last_busy;

  wire [DEPTH-1:0] merge_cmt = cmt_slot & ~alloc_slot;
  wire [DEPTH-1:0] merge_last = last_slot & ~alloc_slot;
  wire [DEPTH-1:0] merge_target = merge_last & ~cmt_slot;

  // ============================================================================
  // Head departure
  // ============================================================================

  reg  [DEPTH-1:0] leave_one;
  reg  [DEPTH-1:0] leave_two;
  reg  [PTR_W-1:0] step_one;
  reg  [PTR_W-1:0] step_two;

  // Merged slots that directly follow the head or a leaving second leave
  // with it, so a coalesced run costs no extra cycles at the head. Both runs
  // and the slots that become the head after them are formed from registers
  // and the late grant only picks one.
  reg  [DEPTH-1:0] after_one;
  reg  [DEPTH-1:0] after_two;

  always @(*) begin : head_run
    integer             k;
    integer             i;
    reg     [DEPTH-1:0] at;
    reg                 merged;
    reg                 run_one;
    reg                 run_two;
    leave_one = lane_head_slot_q;
    leave_two = lane_head_slot_q | {lane_head_slot_q[DEPTH-2:0], lane_head_slot_q[DEPTH-1]};
    after_one = {DEPTH{1'b0}};
    after_two = {DEPTH{1'b0}};
    step_one  = PTR_ONE;
    step_two  = PTR_TWO;
    run_one   = 1'b1;
    run_two   = 1'b1;
    for (k = 1; k < DEPTH; k = k + 1) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        at[i] = lane_head_slot_q[(i+DEPTH-k)%DEPTH];
      end
      merged = |(at & valid_q & committed_q & empty_q);
      after_one = after_one | ({DEPTH{run_one & ~merged}} & at);
      run_one = run_one & merged;
      leave_one = leave_one | ({DEPTH{run_one}} & at);
      step_one = step_one + {{PTR_W - 1{1'b0}}, run_one};
      if (k > 1) begin
        after_two = after_two | ({DEPTH{run_two & ~merged}} & at);
        run_two   = run_two & merged;
        leave_two = leave_two | ({DEPTH{run_two}} & at);
        step_two  = step_two + {{PTR_W - 1{1'b0}}, run_two};
      end
    end
    after_one = after_one | ({DEPTH{run_one}} & lane_head_slot_q);
    after_two = after_two | ({DEPTH{run_two}} & lane_head_slot_q);
  end

  wire [             DEPTH-1:0] leave_slots = second_leaves ? leave_two : leave_one;
  wire [             PTR_W-1:0] head_ptr_one = head_ptr_q + step_one;
  wire [             PTR_W-1:0] head_ptr_two = head_ptr_q + step_two;

  // ============================================================================
  // Fill phases
  // ============================================================================

  // A FILL granted in t is loaded at the end of t + 1, so its half may take
  // its writing grant from t + 2 (ripe). A half that loses its register or
  // is written drops its phase. Allocation clears the phases of a new slot.
  wire [      CRW_DW_WORDS-1:0] head_fill_gnt = st_fgnt_is & st_valid_is;
  wire [         PF_HALVES-1:0] cand_fill_gnt = pf_gnt_is & pf_valid_is;

  reg  [            HALVES-1:0] gone;
  reg  [            HALVES-1:0] fill_next_done;
  reg  [            HALVES-1:0] fill_next_ripe;
  reg  [            HALVES-1:0] fill_next_reg;

  reg  [CRW_PF_DEPTH*DEPTH-1:0] cand_slot;

  always @(*) begin : candidate_slots
    integer c;
    integer i;
    for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        cand_slot[c*DEPTH+i] = lane_head_slot_q[(i+DEPTH-(c+1)%DEPTH)%DEPTH];
      end
    end
  end

  // Fill phase of one half at a slot before the merge: held, ripe, owned.
  function automatic [2:0] phase_at;
    input held;
    input kept;
    input at_head;
    input at_second;
    input [CRW_PF_DEPTH-1:0] at_cand;
    input fill_head;
    input [CRW_PF_DEPTH-1:0] fill_cand;
    input write_head;
    input write_second;
    reg fill;
    reg own;
    reg done;
    begin
      fill     = (at_head & fill_head) | (|(at_cand & fill_cand));
      own      = kept & ~(at_head & write_head) & ~(at_second & write_second);
      done     = (held | fill) & own;
      phase_at = {done, held & done, own};
    end
  endfunction

  always @(*) begin : fill_phase
    integer                    c;
    integer                    e;
    integer                    i;
    integer                    k;
    reg     [       DEPTH-1:0] spot;
    reg     [       DEPTH-1:0] held;
    reg     [       DEPTH-1:0] kept;
    reg     [       DEPTH-1:0] freg_at;
    reg     [CRW_PF_DEPTH-1:0] at_cand;
    reg     [CRW_PF_DEPTH-1:0] fill_cand;
    reg                        leaving;
    reg     [             2:0] phase     [0:1];
    reg                        hand;
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        fill_gnt[i*CRW_DW_WORDS+e] = lane_head_slot_q[i] & head_fill_gnt[e];
        write_gnt[i*CRW_DW_WORDS+e] = (lane_head_slot_q[i] & lane_grant[e])
                                      | (lane_head_slot_q[(i+DEPTH-1)%DEPTH] & nx_grant[e]);
        gone[i*CRW_DW_WORDS+e]      = squashed[i]
                                      | (head_leaves & (second_leaves ? leave_two[i] : leave_one[i]));
        for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
          fill_gnt[i*CRW_DW_WORDS+e] = fill_gnt[i*CRW_DW_WORDS+e]
                                       | (cand_slot[c*DEPTH+i] & cand_fill_gnt[c*CRW_DW_WORDS+e]);
        end
      end
    end

    fill_next_own  = own_now & ~write_gnt & ~gone;
    fill_next_done = (fdone_q | fill_gnt) & fill_next_own;
    fill_next_ripe = fdone_q & fill_next_done;
    fill_next_reg  = freg_now;

    // A store merging at commit hands its fill to the target, which writes
    // the same word. A fill the target already holds is kept and the other
    // register is freed. The phases of both slots are formed again from
    // their one-hot slots, so the hand-over does not wait for a read of the
    // phases above.
    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        spot = (k == 0) ? cmt_slot : last_slot;
        for (i = 0; i < DEPTH; i = i + 1) begin
          held[i] = fdone_q[i*CRW_DW_WORDS+e];
          kept[i] = own_now[i*CRW_DW_WORDS+e] & ~squashed[i];
          freg_at[i] = freg_now[i*CRW_DW_WORDS+e];
        end
        for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
          at_cand[c]   = |(spot & cand_slot[c*DEPTH+:DEPTH]);
          fill_cand[c] = cand_fill_gnt[c*CRW_DW_WORDS+e];
        end
        leaving = head_leaves & (second_leaves ? |(spot & leave_two) : |(spot & leave_one));
        phase[k] = phase_at(
          |(spot & held),
          |(spot & kept) & ~leaving,
          |(spot & lane_head_slot_q),
          |(spot & second_slot),
          at_cand,
          head_fill_gnt[e],
          fill_cand,
          lane_grant[e],
          nx_grant[e]
        );
      end
      hand = merge & phase[0][2] & ~phase[1][2];
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (merge && cmt_slot[i]) begin
          fill_next_done[i*CRW_DW_WORDS+e] = 1'b0;
          fill_next_ripe[i*CRW_DW_WORDS+e] = 1'b0;
          fill_next_own[i*CRW_DW_WORDS+e]  = 1'b0;
        end else if (hand && last_slot[i]) begin
          fill_next_done[i*CRW_DW_WORDS+e] = 1'b1;
          fill_next_ripe[i*CRW_DW_WORDS+e] = phase[0][1];
          fill_next_own[i*CRW_DW_WORDS+e]  = 1'b1;
        end
        if (hand && last_slot[i]) begin
          fill_next_reg[i*CRW_DW_WORDS+e] = |(cmt_slot & freg_at);
        end
      end
    end
  end

  // ============================================================================
  // Next state
  // ============================================================================

  // A merge rewrites its target and empties the committing slot, a grant
  // marks its half done, and a departing head frees its slots. Allocation
  // takes precedence over all of them.
  wire [IDX_W-1:0] cmt_next_idx = cmt_idx + 1'b1;

  always @(*) begin : next_late
    integer i;
    head_ptr_d = head_ptr_q;
    last_idx_d = last_idx_q;
    last_valid_d = last_valid_q;
    valid_d = valid_pre & ~({DEPTH{head_leaves}} & leave_slots & ~alloc_slot);
    committed_d = committed_pre & ~({DEPTH{head_leaves}} & leave_slots & ~alloc_slot);
    empty_d = empty_pre | ({DEPTH{merge}} & merge_cmt);
    event_d      = event_pre | ({DEPTH{merge}} & (cmt_slot | last_slot))
                   | ({DEPTH{|lane_grant}} & lane_head_slot_q) | ({DEPTH{|nx_grant}} & second_slot)
                   | ({DEPTH{head_leaves}} & leave_slots);
    mask_d = mask_pre;
    data_d = data_pre;
    done_d = done_pre;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (merge && merge_cmt[i]) begin
        mask_d[i*DW_BYTES+:DW_BYTES]         = {DW_BYTES{1'b0}};
        done_d[i*CRW_DW_WORDS+:CRW_DW_WORDS] = {CRW_DW_WORDS{1'b1}};
      end else if (merge && merge_target[i]) begin
        mask_d[i*DW_BYTES+:DW_BYTES]         = joined_mask;
        done_d[i*CRW_DW_WORDS+:CRW_DW_WORDS] = empty_halves(joined_mask);
      end
      if (merge && merge_last[i]) begin
        data_d[i*DW_BITS+:DW_BITS] = joined_data;
      end
      done_d[i*CRW_DW_WORDS+:CRW_DW_WORDS] = done_d[i*CRW_DW_WORDS+:CRW_DW_WORDS]
          | ({CRW_DW_WORDS{lane_head_slot_q[i] & ~alloc_slot[i]}} & lane_grant)
          | ({CRW_DW_WORDS{second_slot[i] & ~alloc_slot[i]}} & nx_grant);
    end

    // youngest committed slot with bytes
    if (cmt_second) begin
      last_idx_d   = cmt_next_idx;
      last_valid_d = 1'b1;
    end else if (cmt_first & ~merge) begin
      last_idx_d   = cmt_idx;
      last_valid_d = 1'b1;
    end else if (head_leaves & |(leave_slots & last_slot)) begin
      last_valid_d = 1'b0;
    end

    if (head_leaves) begin
      head_ptr_d = second_leaves ? head_ptr_two : head_ptr_one;
    end

    fdone_d = fill_next_done;
    fripe_d = fill_next_ripe;
    fown_d  = fill_next_own;
    freg_d  = fill_next_reg;
  end

  // ============================================================================
  // Lane copies
  // ============================================================================

  // The offer and request registers take the next state of the slots that
  // are head and second in the next cycle. The register index of an offer is
  // taken from the state at the start of the cycle, or from the merging store
  // for a handed-over fill. It differs from the next index only for a half
  // that takes a new register now, whose fill is not usable before the cycle
  // after next, when the offer has caught up.
  reg [HALVES-1:0] offer_reg;

  always @(*) begin : offer_register
    integer             e;
    integer             i;
    reg     [DEPTH-1:0] held;
    reg     [DEPTH-1:0] index;
    offer_reg = freg_q;
    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        held[i]  = fdone_q[i*CRW_DW_WORDS+e];
        index[i] = freg_q[i*CRW_DW_WORDS+e];
      end
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (merge_early && |(cmt_slot & held) && !(|(last_slot & held)) && last_slot[i]) begin
          offer_reg[i*CRW_DW_WORDS+e] = |(cmt_slot & index);
        end
      end
    end
  end

  reg [     DW_BITS-1:0] wo_head_data_d;
  reg [    DW_BYTES-1:0] wo_head_mask_d;
  reg [CRW_AMO_FN_W-1:0] wo_head_func_d;
  reg [CRW_DW_WORDS-1:0] wo_head_freg_d;
  reg [     DW_BITS-1:0] wo_next_data_d;
  reg [    DW_BYTES-1:0] wo_next_mask_d;
  reg [CRW_DW_WORDS-1:0] wo_next_freg_d;
  reg [CRW_DWADDR_W-1:0] lane_head_dwaddr_d;
  reg [  CRW_KIND_W-1:0] lane_head_kind_d;
  reg [CRW_DWADDR_W-1:0] lane_next_dwaddr_d;
  reg [CRW_DW_WORDS-1:0] lane_head_done_d;
  reg                    lane_head_live_d;
  reg                    lane_head_empty_d;
  reg                    lane_head_dv_d;
  reg [CRW_DW_WORDS-1:0] lane_head_fdone_d;
  reg [CRW_DW_WORDS-1:0] lane_head_fripe_d;
  reg [CRW_DW_WORDS-1:0] lane_head_fown_d;
  reg [       DEPTH-1:0] lane_head_slot_d;
  reg [CRW_DW_WORDS-1:0] lane_next_done_d;
  reg                    lane_next_ok_d;
  reg [CRW_DW_WORDS-1:0] lane_next_fdone_d;
  reg [CRW_DW_WORDS-1:0] lane_next_fripe_d;

  // The next head is the head, the slot after the head run or the slot after
  // the run behind the second. Each choice is read from the state before the
  // late terms through a one-hot AND-OR that settles from registers. The
  // merge and the grants are then applied at the slot chosen, and the head
  // departure only picks one choice at the end.
  localparam integer HEAD_VIEW_W = DW_BITS + DW_BYTES + CRW_AMO_FN_W + CRW_DWADDR_W + CRW_KIND_W
                                   + 5 * CRW_DW_WORDS + 3;
  localparam integer NEXT_VIEW_W = DW_BITS + DW_BYTES + CRW_DWADDR_W + 4 * CRW_DW_WORDS + 1;

  wire [2:0] pick = {head_leaves & second_leaves, head_leaves & ~second_leaves, ~head_leaves};
  wire [DEPTH-1:0] live_pre = valid_pre & committed_pre & ~dead_d;

  reg [HEAD_VIEW_W-1:0] head_view;
  reg [NEXT_VIEW_W-1:0] next_view;

  always @(*) begin : offer_next
    integer                    n;
    integer                    i;
    integer                    e;
    integer                    c;
    integer                    k;
    reg     [       DEPTH-1:0] at;
    reg     [       DEPTH-1:0] leaving;
    reg     [       DEPTH-1:0] spot;
    reg     [       DEPTH-1:0] held;
    reg     [       DEPTH-1:0] kept;
    reg     [CRW_PF_DEPTH-1:0] at_cand;
    reg     [CRW_PF_DEPTH-1:0] fill_cand;
    reg     [             2:0] phase      [0:3];
    reg                        hand;
    reg     [             2:0] on_last    [0:1];
    reg     [             2:0] on_cmt     [0:1];
    reg     [             2:0] on_target  [0:1];
    reg     [             2:0] on_head    [0:1];
    reg     [             2:0] on_second  [0:1];
    reg     [     DW_BITS-1:0] data_base  [0:5];
    reg     [    DW_BYTES-1:0] mask_base  [0:5];
    reg     [CRW_DW_WORDS-1:0] done_base  [0:5];
    reg     [CRW_DW_WORDS-1:0] wo_reg     [0:5];
    reg     [CRW_DWADDR_W-1:0] dwaddr     [0:5];
    reg     [CRW_DW_WORDS-1:0] filled     [0:5];
    reg     [CRW_DW_WORDS-1:0] ripe       [0:5];
    reg     [CRW_DW_WORDS-1:0] owned      [0:2];
    reg     [CRW_AMO_FN_W-1:0] func       [0:2];
    reg     [  CRW_KIND_W-1:0] kind       [0:2];
    reg     [             2:0] empty_base;
    reg     [             2:0] dv;
    reg     [             2:0] live;
    reg     [             2:0] ok;
    reg     [             3:0] data_pick  [0:1];
    reg     [             4:0] mask_pick  [0:1];
    reg     [CRW_DW_WORDS-1:0] done_grant [0:1];

    // choices from the state before the late terms, head (k = 0) and second
    for (n = 0; n < 3; n = n + 1) begin
      at      = (n == 0) ? lane_head_slot_q : (n == 1) ? after_one : after_two;
      leaving = (n == 0) ? {DEPTH{1'b0}} : (n == 1) ? leave_one : leave_two;
      for (k = 0; k < 2; k = k + 1) begin
        spot = (k == 0) ? at : {at[DEPTH-2:0], at[DEPTH-1]};
        data_base[n*2+k] = {DW_BITS{1'b0}};
        mask_base[n*2+k] = {DW_BYTES{1'b0}};
        done_base[n*2+k] = {CRW_DW_WORDS{1'b0}};
        wo_reg[n*2+k]    = {CRW_DW_WORDS{1'b0}};
        dwaddr[n*2+k]    = {CRW_DWADDR_W{1'b0}};
        for (i = 0; i < DEPTH; i = i + 1) begin
          data_base[n*2+k] = data_base[n*2+k] | ({DW_BITS{spot[i]}} & data_pre[i*DW_BITS+:DW_BITS]);
          mask_base[n*2+k] = mask_base[n*2+k] | ({DW_BYTES{spot[i]}} & mask_pre[i*DW_BYTES+:DW_BYTES]);
          done_base[n*2+k] = done_base[n*2+k]
                             | ({CRW_DW_WORDS{spot[i]}} & done_pre[i*CRW_DW_WORDS+:CRW_DW_WORDS]);
          wo_reg[n*2+k] = wo_reg[n*2+k]
                          | ({CRW_DW_WORDS{spot[i]}} & offer_reg[i*CRW_DW_WORDS+:CRW_DW_WORDS]);
          dwaddr[n*2+k] = dwaddr[n*2+k]
                          | ({CRW_DWADDR_W{spot[i]}} & dwaddr_d[i*CRW_DWADDR_W+:CRW_DWADDR_W]);
        end
        on_last[k][n]   = |(spot & merge_last);
        on_cmt[k][n]    = |(spot & merge_cmt);
        on_target[k][n] = |(spot & merge_target);
        on_head[k][n]   = |(spot & lane_head_slot_q & ~alloc_slot);
        on_second[k][n] = |(spot & second_slot & ~alloc_slot);
      end

      func[n]       = {CRW_AMO_FN_W{1'b0}};
      kind[n]       = {CRW_KIND_W{1'b0}};
      empty_base[n] = 1'b0;
      dv[n]         = 1'b0;
      live[n]       = 1'b0;
      ok[n]         = 1'b0;
      for (i = 0; i < DEPTH; i = i + 1) begin
        func[n] = func[n] | ({CRW_AMO_FN_W{at[i]}} & func_d[i*CRW_AMO_FN_W+:CRW_AMO_FN_W]);
        kind[n] = kind[n] | ({CRW_KIND_W{at[i]}} & kind_d[i*CRW_KIND_W+:CRW_KIND_W]);
        empty_base[n] = empty_base[n] | (at[i] & empty_pre[i]);
        dv[n] = dv[n] | (at[i] & dv_d[i]);
        live[n] = live[n] | (at[i] & live_pre[i] & ~(leaving[i] & ~alloc_slot[i]));
        ok[n] = ok[n] | (at[(i+DEPTH-1)%DEPTH] & live_pre[i] & ~(leaving[i] & ~alloc_slot[i])
                         & ~empty_pre[i] & dv_d[i] & (kind_d[i*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE));
      end

      // fill phases at the head, the second, the committing slot and the target
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        for (i = 0; i < DEPTH; i = i + 1) begin
          held[i] = fdone_q[i*CRW_DW_WORDS+e];
          kept[i] = own_now[i*CRW_DW_WORDS+e] & ~squashed[i] & ~leaving[i];
        end
        for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
          fill_cand[c] = cand_fill_gnt[c*CRW_DW_WORDS+e];
        end
        for (k = 0; k < 4; k = k + 1) begin
          spot = (k == 0) ? at : (k == 1) ? {at[DEPTH-2:0], at[DEPTH-1]} : (k == 2) ? cmt_slot : last_slot;
          for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
            at_cand[c] = |(spot & cand_slot[c*DEPTH+:DEPTH]);
          end
          phase[k] = phase_at(
            |(spot & held),
            |(spot & kept),
            |(spot & lane_head_slot_q),
            |(spot & second_slot),
            at_cand,
            head_fill_gnt[e],
            fill_cand,
            lane_grant[e],
            nx_grant[e]
          );
        end

        // A store merging at commit hands its fill to the target.
        hand = merge & phase[2][2] & ~phase[3][2];
        for (k = 0; k < 2; k = k + 1) begin
          spot = (k == 0) ? at : {at[DEPTH-2:0], at[DEPTH-1]};
          if (merge && |(spot & cmt_slot)) begin
            phase[k] = 3'b000;
          end else if (hand && |(spot & last_slot)) begin
            phase[k] = {1'b1, phase[2][1], 1'b1};
          end
          filled[n*2+k][e] = phase[k][2];
          ripe[n*2+k][e]   = phase[k][1];
        end
        owned[n][e] = phase[0][0];
      end
    end

    // The wide fields take one AND-OR over their choices, whose selects are
    // formed from the departure, the merge and registers.
    for (k = 0; k < 2; k = k + 1) begin
      for (n = 0; n < 3; n = n + 1) begin
        data_pick[k][n] = pick[n] & ~(merge & on_last[k][n]);
        mask_pick[k][n] = pick[n] & ~(merge & (on_cmt[k][n] | on_target[k][n]));
      end
      data_pick[k][3] = merge & |(pick & on_last[k]);
      mask_pick[k][3] = merge & |(pick & on_target[k]);
      mask_pick[k][4] = merge & |(pick & on_cmt[k]);
      done_grant[k]   = ({CRW_DW_WORDS{|(pick & on_head[k])}} & lane_grant)
                        | ({CRW_DW_WORDS{|(pick & on_second[k])}}
                           & nx_grant);
    end

    head_view        = {HEAD_VIEW_W{1'b0}};
    next_view        = {NEXT_VIEW_W{1'b0}};
    lane_head_slot_d = {DEPTH{1'b0}};
    for (n = 0; n < 3; n = n + 1) begin
      at = (n == 0) ? lane_head_slot_q : (n == 1) ? after_one : after_two;
      head_view = head_view | {
        {DW_BITS{data_pick[0][n]}} & data_base[n*2],
        {DW_BYTES{mask_pick[0][n]}} & mask_base[n*2],
        {CRW_AMO_FN_W{pick[n]}} & func[n],
        {CRW_DW_WORDS{pick[n]}} & wo_reg[n*2],
        {CRW_DWADDR_W{pick[n]}} & dwaddr[n*2],
        {CRW_KIND_W{pick[n]}} & kind[n],
        {CRW_DW_WORDS{mask_pick[0][n]}} & done_base[n*2],
        pick[n] & live[n],
        pick[n] & empty_base[n],
        pick[n] & dv[n],
        {CRW_DW_WORDS{pick[n]}} & filled[n*2],
        {CRW_DW_WORDS{pick[n]}} & ripe[n*2],
        {CRW_DW_WORDS{pick[n]}} & owned[n]
      };
      next_view = next_view | {
        {DW_BITS{data_pick[1][n]}} & data_base[n*2+1],
        {DW_BYTES{mask_pick[1][n]}} & mask_base[n*2+1],
        {CRW_DW_WORDS{pick[n]}} & wo_reg[n*2+1],
        {CRW_DWADDR_W{pick[n]}} & dwaddr[n*2+1],
        {CRW_DW_WORDS{mask_pick[1][n]}} & done_base[n*2+1],
        pick[n] & ok[n] & ~(merge & on_cmt[1][n]),
        {CRW_DW_WORDS{pick[n]}} & filled[n*2+1],
        {CRW_DW_WORDS{pick[n]}} & ripe[n*2+1]
      };
      lane_head_slot_d = lane_head_slot_d | ({DEPTH{pick[n]}} & at);
    end

    // merge values and writing grants
    head_view = head_view | {
      {DW_BITS{data_pick[0][3]}} & joined_data,
      {DW_BYTES{mask_pick[0][3]}} & joined_mask,
      {CRW_AMO_FN_W + CRW_DW_WORDS + CRW_DWADDR_W + CRW_KIND_W{1'b0}},
      ({CRW_DW_WORDS{mask_pick[0][3]}} & empty_halves(joined_mask)) | {CRW_DW_WORDS{mask_pick[0][4]}
        } | done_grant[0], 1'b0, mask_pick[0][4], {1 + 3 * CRW_DW_WORDS{1'b0}}};
    next_view = next_view | {
      {DW_BITS{data_pick[1][3]}} & joined_data,
      {DW_BYTES{mask_pick[1][3]}} & joined_mask,
      {CRW_DW_WORDS + CRW_DWADDR_W{1'b0}},
      ({CRW_DW_WORDS{mask_pick[1][3]}} & empty_halves(joined_mask)) |
        {CRW_DW_WORDS{mask_pick[1][4]}} | done_grant[1], {1 + 2 * CRW_DW_WORDS{1'b0}}};
  end

  always @(*) begin : offer_fields
    {wo_head_data_d, wo_head_mask_d, wo_head_func_d, wo_head_freg_d, lane_head_dwaddr_d,
     lane_head_kind_d, lane_head_done_d, lane_head_live_d, lane_head_empty_d, lane_head_dv_d,
     lane_head_fdone_d, lane_head_fripe_d, lane_head_fown_d} = head_view;
    {wo_next_data_d, wo_next_mask_d, wo_next_freg_d, lane_next_dwaddr_d, lane_next_done_d,
     lane_next_ok_d, lane_next_fdone_d, lane_next_fripe_d} = next_view;
  end

  // ---------------------------------------------------------------- registers
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wo_head_mask_q     <= {DW_BYTES{1'b0}};
      wo_head_func_q     <= {CRW_AMO_FN_W{1'b0}};
      wo_head_freg_q     <= {CRW_DW_WORDS{1'b0}};
      wo_next_mask_q     <= {DW_BYTES{1'b0}};
      wo_next_freg_q     <= {CRW_DW_WORDS{1'b0}};
      lane_head_dwaddr_q <= {CRW_DWADDR_W{1'b0}};
      lane_head_kind_q   <= {CRW_KIND_W{1'b0}};
      lane_next_dwaddr_q <= {CRW_DWADDR_W{1'b0}};
      lane_head_done_q   <= {CRW_DW_WORDS{1'b0}};
      lane_head_live_q   <= 1'b0;
      lane_head_empty_q  <= 1'b0;
      lane_head_dv_q     <= 1'b0;
      lane_head_fdone_q  <= {CRW_DW_WORDS{1'b0}};
      lane_head_fripe_q  <= {CRW_DW_WORDS{1'b0}};
      lane_head_fown_q   <= {CRW_DW_WORDS{1'b0}};
      lane_head_slot_q   <= {{DEPTH - 1{1'b0}}, 1'b1};
      lane_next_done_q   <= {CRW_DW_WORDS{1'b0}};
      lane_next_ok_q     <= 1'b0;
      lane_next_fdone_q  <= {CRW_DW_WORDS{1'b0}};
      lane_next_fripe_q  <= {CRW_DW_WORDS{1'b0}};
    end else begin
      wo_head_mask_q     <= wo_head_mask_d;
      wo_head_func_q     <= wo_head_func_d;
      wo_head_freg_q     <= wo_head_freg_d;
      wo_next_mask_q     <= wo_next_mask_d;
      wo_next_freg_q     <= wo_next_freg_d;
      lane_head_dwaddr_q <= lane_head_dwaddr_d;
      lane_head_kind_q   <= lane_head_kind_d;
      lane_next_dwaddr_q <= lane_next_dwaddr_d;
      lane_head_done_q   <= lane_head_done_d;
      lane_head_live_q   <= lane_head_live_d;
      lane_head_empty_q  <= lane_head_empty_d;
      lane_head_dv_q     <= lane_head_dv_d;
      lane_head_fdone_q  <= lane_head_fdone_d;
      lane_head_fripe_q  <= lane_head_fripe_d;
      lane_head_fown_q   <= lane_head_fown_d;
      lane_head_slot_q   <= lane_head_slot_d;
      lane_next_done_q   <= lane_next_done_d;
      lane_next_ok_q     <= lane_next_ok_d;
      lane_next_fdone_q  <= lane_next_fdone_d;
      lane_next_fripe_q  <= lane_next_fripe_d;
    end
  end

  // Store bytes carry no reset because every byte is qualified by its mask.
  always @(posedge clk) begin
    wo_head_data_q <= wo_head_data_d;
    wo_next_data_q <= wo_next_data_d;
  end

endmodule
