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
  localparam integer WINDOW = (CRW_PF_DEPTH < DEPTH) ? CRW_PF_DEPTH + 1 : DEPTH;
  localparam integer PAIR_W = CRW_BANK_W - 1;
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

  // ---------------------------------------------------------------- write offers of the head and second
  reg  [             DW_BITS-1:0] wo_head_data_q;
  reg  [            DW_BYTES-1:0] wo_head_mask_q;
  reg  [        CRW_AMO_FN_W-1:0] wo_head_func_q;
  reg  [        CRW_DW_WORDS-1:0] wo_head_freg_q;
  reg  [             DW_BITS-1:0] wo_next_data_q;
  reg  [            DW_BYTES-1:0] wo_next_mask_q;
  reg  [        CRW_DW_WORDS-1:0] wo_next_freg_q;
  reg  [        CRW_DWADDR_W-1:0] lane_head_dwaddr_q;
  reg  [          CRW_KIND_W-1:0] lane_head_kind_q;
  reg  [        CRW_DWADDR_W-1:0] lane_next_dwaddr_q;

  // ---------------------------------------------------------------- lane requests of the head and second
  reg  [        CRW_DW_WORDS-1:0] lane_head_done_q;
  reg                             lane_head_live_q;
  reg                             lane_head_empty_q;
  reg                             lane_head_dv_q;
  reg  [        CRW_DW_WORDS-1:0] lane_head_fdone_q;
  reg  [        CRW_DW_WORDS-1:0] lane_head_fripe_q;
  reg  [        CRW_DW_WORDS-1:0] lane_head_fown_q;
  reg  [               DEPTH-1:0] lane_head_slot_q;
  reg  [        CRW_DW_WORDS-1:0] lane_next_done_q;
  reg                             lane_next_ok_q;
  reg  [        CRW_DW_WORDS-1:0] lane_next_fdone_q;
  reg  [        CRW_DW_WORDS-1:0] lane_next_fripe_q;

  // ---------------------------------------------------------------- next state
  reg  [               PTR_W-1:0] head_ptr_d;
  reg  [               PTR_W-1:0] cmt_ptr_d;
  reg  [               PTR_W-1:0] tail_ptr_d;
  reg  [               IDX_W-1:0] last_idx_d;
  reg                             last_valid_d;
  reg  [               DEPTH-1:0] event_d;
  reg  [               DEPTH-1:0] valid_d;
  reg  [               DEPTH-1:0] committed_d;
  reg  [               DEPTH-1:0] dv_d;
  reg  [               DEPTH-1:0] dead_d;
  reg  [               DEPTH-1:0] empty_d;
  reg  [  DEPTH*CRW_DW_WORDS-1:0] done_d;
  reg  [               DEPTH-1:0] chk_d;
  reg  [              HALVES-1:0] fdone_d;
  reg  [              HALVES-1:0] fripe_d;
  reg  [              HALVES-1:0] fown_d;
  reg  [              HALVES-1:0] freg_d;
  reg  [  DEPTH*CRW_DWADDR_W-1:0] dwaddr_d;
  reg  [      DEPTH*DW_BYTES-1:0] mask_d;
  reg  [     DEPTH*CRW_TAG_W-1:0] tag_d;
  reg  [    DEPTH*CRW_KIND_W-1:0] kind_d;
  reg  [  DEPTH*CRW_AMO_FN_W-1:0] func_d;
  reg  [DEPTH*CRW_BYTE_OFF_W-1:0] off_d;
  reg  [       DEPTH*DW_BITS-1:0] data_d;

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

  // ---------------------------------------------------------------- half empty and full flags
  function automatic [CRW_DW_WORDS-1:0] empty_halves;
    input [DW_BYTES-1:0] mask;
    begin
      empty_halves = {~|mask[DW_BYTES-1:HALF_BYTES], ~|mask[HALF_BYTES-1:0]};
    end
  endfunction

  function automatic [CRW_DW_WORDS-1:0] full_halves;
    input [DW_BYTES-1:0] mask;
    begin
      full_halves = {&mask[DW_BYTES-1:HALF_BYTES], &mask[HALF_BYTES-1:0]};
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
  assign atom_tag = tag_q[head_idx*CRW_TAG_W+:CRW_TAG_W];
  assign atom_kind = head_kind;

  // The lane fields follow the head entry in every cycle, valid or not, so the
  // crossbar can find a guard hold without looking at st_valid_is. Address,
  // kind, the write offer and the state bits of the request come from copies
  // of the head slot, because the banks arbitrate on them and merge and
  // encode the offer before the grant is known. Only the grant, the hold and
  // the atomic slot act on the request within the cycle.
  assign st_valid_is = ~head_done & {CRW_DW_WORDS{head_store | (head_atom & atom_slot_is)}};
  assign st_dwaddr_is = lane_head_dwaddr_q;
  assign st_wdata_is = wo_head_data_q;
  assign st_wmask_is = wo_head_mask_q;
  assign st_kind_is = head_kind;
  assign st_func_is = wo_head_func_q;
  assign st_wo_freg_is = wo_head_freg_q;

  // A ready SC or AMO stays off the lane while it is held or waits for its
  // slot. The guards must still count it as a waiting write, or an LR of the
  // guard's own hart arms again over it.
  assign st_atom_is = head_atom;

  // ============================================================================
  // Fill window
  // ============================================================================

  // The window is the head and the candidates behind it. A partial half or an
  // AMO owns one of the lane's two fill registers at its bank while it is one
  // of the two oldest halves in the window there that need or hold a fill.
  wire [IDX_W-1:0] second_idx = head_idx + 1'b1;

  reg  [DEPTH-1:0] ent_store;
  reg  [HALVES-1:0] fill_kind;
  reg  [HALVES-1:0] need;
  reg  [HALVES-1:0] need_any;
  reg  [HALVES-1:0] shadow;
  reg  [HALVES-1:0] own_now;
  reg  [HALVES-1:0] freg_now;
  reg  [ DEPTH-1:0] committing;
  reg  [ DEPTH-1:0] squashed;
  reg  [ PTR_W-1:0] squash_count;
  reg  [ DEPTH-1:0] squash_kept;

  always @(*) begin : fill_window
    integer             i;
    integer             e;
    integer             p;
    integer             q;
    reg     [IDX_W-1:0] slot;
    reg     [IDX_W-1:0] other;
    reg     [      1:0] older;
    reg                 run;
    reg                 elig;
    reg                 mate;
    reg                 mate_old;
    reg     [IDX_W-1:0] mate_slot;
    reg     [DW_BYTES-1:0] mask;

    for (i = 0; i < DEPTH; i = i + 1) begin
      ent_store[i] = kind_q[i*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE;
      mask = mask_q[i*DW_BYTES+:DW_BYTES];
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        fill_kind[i*CRW_DW_WORDS+e] = (|mask[e*HALF_BYTES+:HALF_BYTES]) &
            ((kind_q[i*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_AMO)
             | (ent_store[i] & ~&mask[e*HALF_BYTES+:HALF_BYTES]));
      end
    end

    // eligible slots in program order
    need   = {HALVES{1'b0}};
    shadow = {HALVES{1'b0}};
    run  = 1'b1;
    for (p = 0; p < WINDOW; p = p + 1) begin
      slot = head_idx + p[IDX_W-1:0];
      if (p == 0) begin
        elig = valid_q[slot] & ~dead_q[slot] & ~empty_q[slot]
               & ((committed_q[slot] & (kind_q[slot*CRW_KIND_W+:CRW_KIND_W] != CRW_KIND_LR))
                  | (chk_q[slot] & ent_store[slot]));
      end else begin
        run  = run & valid_q[slot]
               & (empty_q[slot] | (~dead_q[slot] & (chk_q[slot] | committed_q[slot]) & ent_store[slot]));
        elig = run & ~empty_q[slot];
      end
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        i = slot * CRW_DW_WORDS + e;
        need[i] = need[i] | (elig & ~done_q[i] & (fill_kind[i] | fdone_q[i]));
      end
    end

    // A younger half of a word that an older half in the window still needs
    // waits, because it usually merges into the older one at commit, which
    // then writes both with a single fill.
    for (p = 1; p < WINDOW; p = p + 1) begin
      slot = head_idx + p[IDX_W-1:0];
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        for (q = 0; q < p; q = q + 1) begin
          other = head_idx + q[IDX_W-1:0];
          if (need[other*CRW_DW_WORDS+e] &&
              dwaddr_q[other*CRW_DWADDR_W+:CRW_DWADDR_W] == dwaddr_q[slot*CRW_DWADDR_W+:CRW_DWADDR_W]) begin
            shadow[slot*CRW_DW_WORDS+e] = 1'b1;
          end
        end
      end
    end
    need_any = need;
    need     = need & ~shadow;

    // two oldest holders per bank
    own_now  = {HALVES{1'b0}};
    freg_now = freg_q;
    for (p = 0; p < WINDOW; p = p + 1) begin
      slot = head_idx + p[IDX_W-1:0];
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        older = 2'd0;
        for (q = 0; q < p; q = q + 1) begin
          other = head_idx + q[IDX_W-1:0];
          if (need[other*CRW_DW_WORDS+e] && older != 2'd2 &&
              dwaddr_q[other*CRW_DWADDR_W+:PAIR_W] == dwaddr_q[slot*CRW_DWADDR_W+:PAIR_W]) begin
            older = older + 2'd1;
          end
        end
        own_now[slot*CRW_DW_WORDS+e] = need[slot*CRW_DW_WORDS+e] & (older != 2'd2);
      end
    end

    // A continuing holder keeps its register. A new one takes the register
    // the other holder at that bank does not keep, the older new one first.
    for (p = 0; p < WINDOW; p = p + 1) begin
      slot = head_idx + p[IDX_W-1:0];
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        i         = slot * CRW_DW_WORDS + e;
        mate      = 1'b0;
        mate_old  = 1'b0;
        mate_slot = slot;
        for (q = 0; q < WINDOW; q = q + 1) begin
          other = head_idx + q[IDX_W-1:0];
          if (q != p && own_now[other*CRW_DW_WORDS+e] &&
              dwaddr_q[other*CRW_DWADDR_W+:PAIR_W] == dwaddr_q[slot*CRW_DWADDR_W+:PAIR_W]) begin
            mate      = 1'b1;
            mate_old  = q < p;
            mate_slot = other;
          end
        end
        if (!(own_now[i] && fown_q[i])) begin
          if (mate && fown_q[mate_slot*CRW_DW_WORDS+e]) begin
            freg_now[i] = ~freg_q[mate_slot*CRW_DW_WORDS+e];
          end else begin
            freg_now[i] = mate & mate_old;
          end
        end
      end
    end
  end

  assign st_fill_is  = lane_head_fdone_q;
  assign st_ripe_is  = lane_head_fripe_q;

  // ---------------------------------------------------------------- head fill register
  // A head half that fills or merges holds a register of its bank. One it
  // held in the cycle before is kept, so its index is read from its slot. A
  // copy loaded from the next state would put the whole window choice and
  // the grants before one register, which misses the clock. A new
  // holder takes the register its mate does not keep, the mate being the
  // first half after the head at that bank which needs a fill and does not
  // wait for the head or another older half of its word. The search agrees
  // with the window's choice whenever the head half needs a fill, which is
  // the only case in which a bank uses the index.
  reg [CRW_DW_WORDS-1:0] head_new_reg;

  always @(*) begin : head_register
    integer             p;
    integer             q;
    integer             e;
    reg     [IDX_W-1:0] slot;
    reg     [IDX_W-1:0] other;
    reg                 found;
    reg                 covered;
    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      head_new_reg[e] = 1'b0;
      found           = 1'b0;
      for (p = 1; p < WINDOW; p = p + 1) begin
        slot    = head_idx + p[IDX_W-1:0];
        covered = dwaddr_q[slot*CRW_DWADDR_W+:CRW_DWADDR_W] == lane_head_dwaddr_q;
        for (q = 1; q < p; q = q + 1) begin
          other = head_idx + q[IDX_W-1:0];
          if (need_any[other*CRW_DW_WORDS+e] &&
              dwaddr_q[other*CRW_DWADDR_W+:CRW_DWADDR_W] == dwaddr_q[slot*CRW_DWADDR_W+:CRW_DWADDR_W]) begin
            covered = 1'b1;
          end
        end
        if (!found && need_any[slot*CRW_DW_WORDS+e] && !covered &&
            dwaddr_q[slot*CRW_DWADDR_W+:PAIR_W] == lane_head_dwaddr_q[PAIR_W-1:0]) begin
          found           = 1'b1;
          head_new_reg[e] = fown_q[slot*CRW_DW_WORDS+e] & ~freg_q[slot*CRW_DW_WORDS+e];
        end
      end
    end
  end

  assign st_freg_is  = (lane_head_fown_q & freg_q[head_idx*CRW_DW_WORDS+:CRW_DW_WORDS])
                       | (~lane_head_fown_q & head_new_reg);

  // ---------------------------------------------------------------- FILL requests
  // A candidate asks from the cycle in which it takes its register, and only
  // while no older half at its bank that holds no register could take it
  // from the candidate in this cycle. In its first cycle as a holder it asks
  // with the register chosen now, and only if no half at its bank holds a
  // fill in that register, because such a fill is released in this cycle.
  // Later it asks from registers and the squash inputs alone.
  // The head asks with the register chosen now, but in its first cycle as a
  // holder not while another half at its bank holds a fill, which it could
  // give up to the head in this cycle.
  reg  [HALVES-1:0] fill_threat;
  reg  [CRW_DW_WORDS-1:0] head_wait;

  always @(*) begin : fill_hold
    integer             p;
    integer             q;
    integer             i;
    integer             e;
    reg     [IDX_W-1:0] slot;
    reg     [IDX_W-1:0] other;
    fill_threat = {HALVES{1'b0}};
    for (p = 1; p < WINDOW; p = p + 1) begin
      slot = head_idx + p[IDX_W-1:0];
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        for (q = 0; q < p; q = q + 1) begin
          other = head_idx + q[IDX_W-1:0];
          if (valid_q[other] && fill_kind[other*CRW_DW_WORDS+e] && !done_q[other*CRW_DW_WORDS+e] &&
              !fown_q[other*CRW_DW_WORDS+e] &&
              dwaddr_q[other*CRW_DWADDR_W+:PAIR_W] == dwaddr_q[slot*CRW_DWADDR_W+:PAIR_W]) begin
            fill_threat[slot*CRW_DW_WORDS+e] = 1'b1;
          end
        end
      end
    end

    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      head_wait[e] = 1'b0;
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (!lane_head_slot_q[i] && fdone_q[i*CRW_DW_WORDS+e] && !lane_head_fown_q[e] &&
            dwaddr_q[i*CRW_DWADDR_W+:PAIR_W] == lane_head_dwaddr_q[PAIR_W-1:0]) begin
          head_wait[e] = 1'b1;
        end
      end
    end
  end

  assign st_fwait_is = head_wait;

  // ---------------------------------------------------------------- fill-ahead candidates
  // Candidate c is the slot head + 1 + c. A candidate squashed in this cycle
  // asks for no FILL, because it gives its register up now.
  reg [     FREL_W-1:0] fill_held;
  reg [  PF_HALVES-1:0] pf_valid;
  reg [PF_DWADDR_W-1:0] pf_dwaddr;
  reg [  PF_HALVES-1:0] pf_freg;

  always @(*) begin : fill_ahead
    integer             c;
    integer             e;
    integer             i;
    reg     [IDX_W-1:0] slot;
    reg                 take;

    // registers holding a fill
    fill_held = {FREL_W{1'b0}};
    for (i = 0; i < HALVES; i = i + 1) begin
      slot = i[IDX_W:1];
      if (fdone_q[i]) begin
        fill_held[{dwaddr_q[slot*CRW_DWADDR_W+:PAIR_W], i[0], freg_q[i]}] = 1'b1;
      end
    end

    for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
      slot = head_idx + c[IDX_W-1:0] + 1'b1;
      pf_dwaddr[c*CRW_DWADDR_W+:CRW_DWADDR_W] = dwaddr_q[slot*CRW_DWADDR_W+:CRW_DWADDR_W];
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        i    = slot * CRW_DW_WORDS + e;
        take = own_now[i] & ~fill_held[{dwaddr_q[slot*CRW_DWADDR_W+:PAIR_W], e[0], freg_now[i]}];
        pf_valid[c*CRW_DW_WORDS+e] = (c + 1 < DEPTH) & (fown_q[i] | take)
                                     & fill_kind[i] & ~fdone_q[i]
                                     & ~fill_threat[i] & ~squash_kept[slot];
        pf_freg[c*CRW_DW_WORDS+e]  = fown_q[i] ? freg_q[i] : freg_now[i];
      end
    end
  end

  assign pf_valid_is  = pf_valid;
  assign pf_dwaddr_is = pf_dwaddr;
  assign pf_freg_is   = pf_freg;

  // ---------------------------------------------------------------- second entry
  // The second is offered only while the head has one half left and that
  // half can take its writing grant, so a grant of the head at its bank ends
  // the head and the pair is written in program order.
  // Both pair halves need a fill only as partial store halves, so their fill
  // kinds are taken from the offer masks. The head kind only matters for a
  // store head, and the second is a store whenever it is offered.
  wire [CRW_DW_WORDS-1:0] head_partial = ~empty_halves(wo_head_mask_q) & ~full_halves(wo_head_mask_q);
  wire [CRW_DW_WORDS-1:0] next_partial = ~empty_halves(wo_next_mask_q) & ~full_halves(wo_next_mask_q);
  wire [CRW_DW_WORDS-1:0] head_ready = (st_fill_is & st_ripe_is) | (~st_fill_is & ~head_partial);
  wire [CRW_DW_WORDS-1:0] head_left = ~head_done;
  wire                    head_one = head_left[0] ^ head_left[1];
  wire                    pair_ok = head_store & head_one & |(head_left & head_ready) & (DEPTH > 1)
                                    & lane_next_ok_q;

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
  wire                    second_leaves = (|nx_grant) & (&(nx_done | nx_grant));

  // Merged slots that directly follow the head or a leaving second leave
  // with it, so a coalesced run costs no extra cycles at the head. Both runs
  // are formed from registers and the late grant only picks one.
  reg  [       DEPTH-1:0] leave_one;
  reg  [       DEPTH-1:0] leave_two;
  reg  [       PTR_W-1:0] step_one;
  reg  [       PTR_W-1:0] step_two;

  always @(*) begin : head_run
    integer             k;
    reg     [IDX_W-1:0] slot;
    reg                 run_one;
    reg                 run_two;
    leave_one             = {DEPTH{1'b0}};
    leave_one[head_idx]   = 1'b1;
    leave_two             = leave_one;
    leave_two[second_idx] = 1'b1;
    step_one              = PTR_ONE;
    step_two              = PTR_TWO;
    run_one               = 1'b1;
    run_two               = 1'b1;
    for (k = 1; k < DEPTH; k = k + 1) begin
      slot    = head_idx + k[IDX_W-1:0];
      run_one = run_one & valid_q[slot] & committed_q[slot] & empty_q[slot];
      if (run_one) begin
        leave_one[slot] = 1'b1;
        step_one        = step_one + 1'b1;
      end
      if (k > 1) begin
        run_two = run_two & valid_q[slot] & committed_q[slot] & empty_q[slot];
        if (run_two) begin
          leave_two[slot] = 1'b1;
          step_two        = step_two + 1'b1;
        end
      end
    end
  end

  wire [DEPTH-1:0] leave_slots = second_leaves ? leave_two : leave_one;
  wire [PTR_W-1:0] head_step = second_leaves ? step_two : step_one;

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
  // with a half granted now or earlier would lose the new bytes.
  wire [DW_BYTES-1:0] last_mask = mask_q[last_idx_q*DW_BYTES+:DW_BYTES];
  wire [CRW_DW_WORDS-1:0] last_done = done_q[last_idx_q*CRW_DW_WORDS+:CRW_DW_WORDS];
  wire [CRW_DW_WORDS-1:0] last_granted = last_done & ~empty_halves(last_mask);
  wire last_busy = ((last_idx_q == head_idx) & (|lane_grant))
                   | ((last_idx_q == second_idx) & (|nx_grant));
  wire                merge        = cmt_first & last_valid_q
      & (kind_q[cmt_idx*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE)
      & (kind_q[last_idx_q*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE)
      & (dwaddr_q[cmt_idx*CRW_DWADDR_W+:CRW_DWADDR_W]
         == dwaddr_q[last_idx_q*CRW_DWADDR_W+:CRW_DWADDR_W])
      & ~|last_granted & ~last_busy;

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

  // ============================================================================
  // Fill phases
  // ============================================================================

  // A FILL granted in t is loaded at the end of t + 1, so its half may take
  // its writing grant from t + 2 (ripe). A half that loses its register or
  // is written drops its phase. Allocation clears the phases of a new slot.
  reg [HALVES-1:0] fill_gnt;
  reg [HALVES-1:0] write_gnt;
  reg [HALVES-1:0] gone;
  reg [HALVES-1:0] fill_next_done;
  reg [HALVES-1:0] fill_next_ripe;
  reg [HALVES-1:0] fill_next_own;
  reg [HALVES-1:0] fill_next_reg;

  always @(*) begin : fill_phase
    integer             c;
    integer             e;
    integer             i;
    reg     [IDX_W-1:0] slot;
    fill_gnt  = {HALVES{1'b0}};
    write_gnt = {HALVES{1'b0}};
    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      fill_gnt[head_idx*CRW_DW_WORDS+e]    = st_fgnt_is[e] & st_valid_is[e];
      write_gnt[head_idx*CRW_DW_WORDS+e]   = lane_grant[e];
      write_gnt[second_idx*CRW_DW_WORDS+e] = write_gnt[second_idx*CRW_DW_WORDS+e] | nx_grant[e];
    end
    for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
      slot = head_idx + c[IDX_W-1:0] + 1'b1;
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        fill_gnt[slot*CRW_DW_WORDS+e] = fill_gnt[slot*CRW_DW_WORDS+e]
                                        | (pf_gnt_is[c*CRW_DW_WORDS+e] & pf_valid[c*CRW_DW_WORDS+e]);
      end
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        gone[i*CRW_DW_WORDS+e] = squashed[i] | (head_leaves & leave_slots[i]);
      end
    end

    fill_next_own  = own_now & ~write_gnt & ~gone;
    fill_next_done = (fdone_q | fill_gnt) & fill_next_own;
    fill_next_ripe = fdone_q & fill_next_done;
    fill_next_reg  = freg_now;

    // A store merging at commit hands its fill to the target, which writes
    // the same word. A fill the target already holds is kept and the other
    // register is freed.
    if (merge) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        if (fill_next_done[cmt_idx*CRW_DW_WORDS+e] && !fill_next_done[last_idx_q*CRW_DW_WORDS+e]) begin
          fill_next_done[last_idx_q*CRW_DW_WORDS+e] = 1'b1;
          fill_next_ripe[last_idx_q*CRW_DW_WORDS+e] = fill_next_ripe[cmt_idx*CRW_DW_WORDS+e];
          fill_next_own[last_idx_q*CRW_DW_WORDS+e]  = 1'b1;
          fill_next_reg[last_idx_q*CRW_DW_WORDS+e]  = fill_next_reg[cmt_idx*CRW_DW_WORDS+e];
        end
        fill_next_done[cmt_idx*CRW_DW_WORDS+e] = 1'b0;
        fill_next_ripe[cmt_idx*CRW_DW_WORDS+e] = 1'b0;
        fill_next_own[cmt_idx*CRW_DW_WORDS+e]  = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- fill register release
  // A holder with a FILL granted that loses its register to an older half or
  // is squashed releases the register at its bank in that cycle. A merge
  // that leaves a fill needless always finds the merging half displaced by
  // the target, which needs the same word, so the release does not wait for
  // the merge and the grants. No half is granted a FILL in a cycle in which
  // it gives up its register.
  reg [FREL_W-1:0] fill_release;

  always @(*) begin : fill_free
    integer             i;
    reg     [IDX_W-1:0] slot;
    fill_release = {FREL_W{1'b0}};
    for (i = 0; i < HALVES; i = i + 1) begin
      slot = i[IDX_W:1];
      if (fdone_q[i] && (!own_now[i] || squash_kept[slot])) begin
        fill_release[{dwaddr_q[slot*CRW_DWADDR_W+:PAIR_W], i[0], freg_q[i]}] = 1'b1;
      end
    end
  end

  assign st_frel_is = fill_release;

  // ============================================================================
  // Next state
  // ============================================================================

  wire [IDX_W-1:0] alloc_next_idx = tail_idx + 1'b1;

  always @(*) begin : next_state
    head_ptr_d   = head_ptr_q;
    cmt_ptr_d    = cmt_ptr_q;
    tail_ptr_d   = tail_ptr_q;
    last_idx_d   = last_idx_q;
    last_valid_d = last_valid_q;
    event_d      = {DEPTH{1'b0}};
    valid_d      = valid_q;
    committed_d  = committed_q;
    dv_d         = dv_q;
    dead_d       = dead_q;
    empty_d      = empty_q;
    done_d       = done_q;
    chk_d        = chk_q;
    dwaddr_d     = dwaddr_q;
    mask_d       = mask_q;
    tag_d        = tag_q;
    kind_d       = kind_q;
    func_d       = func_q;
    off_d        = off_q;
    data_d       = data_with_sd;

    // store data
    dv_d         = dv_q | sd_match;
    event_d      = event_d | sd_match;

    // kill after a failed check
    if (kill_valid_bk) begin
      dead_d[kill_idx_bk] = dead_q[kill_idx_bk] | (valid_q[kill_idx_bk]
                            & ~committed_q[kill_idx_bk]);
      event_d[kill_idx_bk] = 1'b1;
      if (kill_two_bk) begin
        dead_d[kill_next_idx] = dead_q[kill_next_idx] | (valid_q[kill_next_idx]
                                & ~committed_q[kill_next_idx]);
        event_d[kill_next_idx] = 1'b1;
      end
    end

    // check passed
    if (pass_valid_bk) begin
      chk_d[pass_idx_bk] = 1'b1;
      if (pass_two_bk) begin
        chk_d[pass_next_idx] = 1'b1;
      end
    end

    // commit and merge
    committed_d = committed_q | committing;
    cmt_ptr_d   = cmt_ptr_q + {{PTR_W - 1{1'b0}}, cmt_first} + {{PTR_W - 1{1'b0}}, cmt_second};
    if (merge) begin
      mask_d[last_idx_q*DW_BYTES+:DW_BYTES]         = joined_mask;
      data_d[last_idx_q*DW_BITS+:DW_BITS]           = joined_data;
      done_d[last_idx_q*CRW_DW_WORDS+:CRW_DW_WORDS] = empty_halves(joined_mask);
      mask_d[cmt_idx*DW_BYTES+:DW_BYTES]            = {DW_BYTES{1'b0}};
      done_d[cmt_idx*CRW_DW_WORDS+:CRW_DW_WORDS]    = {CRW_DW_WORDS{1'b1}};
      empty_d[cmt_idx]                              = 1'b1;
      event_d[cmt_idx]                              = 1'b1;
      event_d[last_idx_q]                           = 1'b1;
    end

    // youngest committed slot with bytes
    if (cmt_second) begin
      last_idx_d   = cmt_next_idx;
      last_valid_d = 1'b1;
    end else if (cmt_first & ~merge) begin
      last_idx_d   = cmt_idx;
      last_valid_d = 1'b1;
    end else if (head_leaves & leave_slots[last_idx_q]) begin
      last_valid_d = 1'b0;
    end

    // drain and atomic release
    done_d[head_idx*CRW_DW_WORDS+:CRW_DW_WORDS] = done_d[head_idx*CRW_DW_WORDS+:CRW_DW_WORDS]
        | lane_grant;
    done_d[second_idx*CRW_DW_WORDS+:CRW_DW_WORDS] = done_d[second_idx*CRW_DW_WORDS+:CRW_DW_WORDS]
        | nx_grant;
    if (|lane_grant) begin
      event_d[head_idx] = 1'b1;
    end
    if (|nx_grant) begin
      event_d[second_idx] = 1'b1;
    end
    if (head_leaves) begin
      valid_d     = valid_d & ~leave_slots;
      committed_d = committed_d & ~leave_slots;
      event_d     = event_d | leave_slots;
      head_ptr_d  = head_ptr_q + head_step;
    end

    // squash
    valid_d = valid_d & ~squashed;
    event_d = event_d | squashed;

    // fill phases
    fdone_d = fill_next_done;
    fripe_d = fill_next_ripe;
    fown_d  = fill_next_own;
    freg_d  = fill_next_reg;

    // allocation
    if (alloc_valid_is) begin
      valid_d[tail_idx]                              = ~alloc_squashed;
      committed_d[tail_idx]                          = 1'b0;
      dv_d[tail_idx]                                 = alloc_sd | (alloc_kind_is == CRW_KIND_LR);
      dead_d[tail_idx]                               = 1'b0;
      chk_d[tail_idx]                                = 1'b0;
      empty_d[tail_idx]                              = 1'b0;
      done_d[tail_idx*CRW_DW_WORDS+:CRW_DW_WORDS]    = empty_halves(alloc_mask0_is);
      dwaddr_d[tail_idx*CRW_DWADDR_W+:CRW_DWADDR_W]  = alloc_dwaddr_is;
      mask_d[tail_idx*DW_BYTES+:DW_BYTES]            = alloc_mask0_is;
      tag_d[tail_idx*CRW_TAG_W+:CRW_TAG_W]           = alloc_tag_is;
      kind_d[tail_idx*CRW_KIND_W+:CRW_KIND_W]        = alloc_kind_is;
      func_d[tail_idx*CRW_AMO_FN_W+:CRW_AMO_FN_W]    = alloc_func_is;
      off_d[tail_idx*CRW_BYTE_OFF_W+:CRW_BYTE_OFF_W] = alloc_off_is;
      data_d[tail_idx*DW_BITS+:DW_BITS]              = lane_data(sd_data, alloc_off_is);
      if (alloc_two_is) begin
        valid_d[alloc_next_idx] = ~alloc_squashed;
        committed_d[alloc_next_idx] = 1'b0;
        dv_d[alloc_next_idx] = alloc_sd | (alloc_kind_is == CRW_KIND_LR);
        dead_d[alloc_next_idx] = 1'b0;
        chk_d[alloc_next_idx] = 1'b0;
        empty_d[alloc_next_idx] = 1'b0;
        done_d[alloc_next_idx*CRW_DW_WORDS+:CRW_DW_WORDS] = empty_halves(alloc_mask1_is);
        dwaddr_d[alloc_next_idx*CRW_DWADDR_W+:CRW_DWADDR_W] = alloc_dwaddr_is + 1'b1;
        mask_d[alloc_next_idx*DW_BYTES+:DW_BYTES] = alloc_mask1_is;
        tag_d[alloc_next_idx*CRW_TAG_W+:CRW_TAG_W] = alloc_tag_is;
        kind_d[alloc_next_idx*CRW_KIND_W+:CRW_KIND_W] = alloc_kind_is;
        func_d[alloc_next_idx*CRW_AMO_FN_W+:CRW_AMO_FN_W] = alloc_func_is;
        off_d[alloc_next_idx*CRW_BYTE_OFF_W+:CRW_BYTE_OFF_W] = alloc_off_is;
        data_d[alloc_next_idx*DW_BITS+:DW_BITS] = lane_data(sd_data, alloc_off_is);
      end
    end
    tail_ptr_d = tail_ptr_q + alloc_count - squash_count;
  end

  // ---------------------------------------------------------------- write offers
  // The offer registers take the next state of the slots that are head and
  // second in the next cycle. The three choices are read from the next state
  // and the grant only selects among them. The register index is taken from
  // the state at the start of the cycle, or from the merging store for a
  // handed-over fill. It differs from the next index only for a half that
  // takes a new register now, whose fill is not usable before the cycle
  // after next, when the offer has caught up. The hand-over is taken from a
  // merge condition without the grants and the check result of the cycle,
  // because a wrong guess only touches a half without a usable fill.
  wire merge_early = cmt_first_kept & last_valid_q
      & (kind_q[cmt_idx*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE)
      & (kind_q[last_idx_q*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE)
      & (dwaddr_q[cmt_idx*CRW_DWADDR_W+:CRW_DWADDR_W]
         == dwaddr_q[last_idx_q*CRW_DWADDR_W+:CRW_DWADDR_W]);

  reg [HALVES-1:0] offer_reg;

  always @(*) begin : offer_register
    integer e;
    offer_reg = freg_q;
    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      if (merge_early && fdone_q[cmt_idx*CRW_DW_WORDS+e] && !fdone_q[last_idx_q*CRW_DW_WORDS+e]) begin
        offer_reg[last_idx_q*CRW_DW_WORDS+e] = freg_q[cmt_idx*CRW_DW_WORDS+e];
      end
    end
  end

  wire [IDX_W-1:0] head_after_one = head_idx + step_one[IDX_W-1:0];
  wire [IDX_W-1:0] head_after_two = head_idx + step_two[IDX_W-1:0];

  reg  [DW_BITS-1:0] wo_head_data_d;
  reg  [DW_BYTES-1:0] wo_head_mask_d;
  reg  [CRW_AMO_FN_W-1:0] wo_head_func_d;
  reg  [CRW_DW_WORDS-1:0] wo_head_freg_d;
  reg  [DW_BITS-1:0] wo_next_data_d;
  reg  [DW_BYTES-1:0] wo_next_mask_d;
  reg  [CRW_DW_WORDS-1:0] wo_next_freg_d;
  reg  [CRW_DWADDR_W-1:0] lane_head_dwaddr_d;
  reg  [CRW_KIND_W-1:0] lane_head_kind_d;
  reg  [CRW_DWADDR_W-1:0] lane_next_dwaddr_d;
  reg  [CRW_DW_WORDS-1:0] lane_head_done_d;
  reg                     lane_head_live_d;
  reg                     lane_head_empty_d;
  reg                     lane_head_dv_d;
  reg  [CRW_DW_WORDS-1:0] lane_head_fdone_d;
  reg  [CRW_DW_WORDS-1:0] lane_head_fripe_d;
  reg  [CRW_DW_WORDS-1:0] lane_head_fown_d;
  reg  [       DEPTH-1:0] lane_head_slot_d;
  reg  [CRW_DW_WORDS-1:0] lane_next_done_d;
  reg                     lane_next_ok_d;
  reg  [CRW_DW_WORDS-1:0] lane_next_fdone_d;
  reg  [CRW_DW_WORDS-1:0] lane_next_fripe_d;

  always @(*) begin : offer_next
    reg [IDX_W-1:0] slot [0:2];
    reg [IDX_W-1:0] next [0:2];
    reg [IDX_W-1:0] head;
    reg [IDX_W-1:0] second;
    integer         n;
    integer         pick;
    slot[0] = head_idx;
    slot[1] = head_after_one;
    slot[2] = head_after_two;
    pick    = head_leaves ? (second_leaves ? 2 : 1) : 0;
    for (n = 0; n < 3; n = n + 1) begin
      next[n] = slot[n] + 1'b1;
    end
    wo_head_data_d = data_d[slot[0]*DW_BITS+:DW_BITS];
    wo_head_mask_d = mask_d[slot[0]*DW_BYTES+:DW_BYTES];
    wo_head_func_d = func_d[slot[0]*CRW_AMO_FN_W+:CRW_AMO_FN_W];
    wo_head_freg_d = offer_reg[slot[0]*CRW_DW_WORDS+:CRW_DW_WORDS];
    wo_next_data_d = data_d[next[0]*DW_BITS+:DW_BITS];
    wo_next_mask_d = mask_d[next[0]*DW_BYTES+:DW_BYTES];
    wo_next_freg_d = offer_reg[next[0]*CRW_DW_WORDS+:CRW_DW_WORDS];
    lane_head_dwaddr_d = dwaddr_d[slot[0]*CRW_DWADDR_W+:CRW_DWADDR_W];
    lane_head_kind_d   = kind_d[slot[0]*CRW_KIND_W+:CRW_KIND_W];
    lane_next_dwaddr_d = dwaddr_d[next[0]*CRW_DWADDR_W+:CRW_DWADDR_W];
    for (n = 1; n < 3; n = n + 1) begin
      if (pick == n) begin
        wo_head_data_d = data_d[slot[n]*DW_BITS+:DW_BITS];
        wo_head_mask_d = mask_d[slot[n]*DW_BYTES+:DW_BYTES];
        wo_head_func_d = func_d[slot[n]*CRW_AMO_FN_W+:CRW_AMO_FN_W];
        wo_head_freg_d = offer_reg[slot[n]*CRW_DW_WORDS+:CRW_DW_WORDS];
        wo_next_data_d = data_d[next[n]*DW_BITS+:DW_BITS];
        wo_next_mask_d = mask_d[next[n]*DW_BYTES+:DW_BYTES];
        wo_next_freg_d = offer_reg[next[n]*CRW_DW_WORDS+:CRW_DW_WORDS];
        lane_head_dwaddr_d = dwaddr_d[slot[n]*CRW_DWADDR_W+:CRW_DWADDR_W];
        lane_head_kind_d   = kind_d[slot[n]*CRW_KIND_W+:CRW_KIND_W];
        lane_next_dwaddr_d = dwaddr_d[next[n]*CRW_DWADDR_W+:CRW_DWADDR_W];
      end
    end

    // request state of the next head and second
    head = slot[0];
    for (n = 1; n < 3; n = n + 1) begin
      if (pick == n) begin
        head = slot[n];
      end
    end
    second = head + 1'b1;
    lane_head_done_d  = done_d[head*CRW_DW_WORDS+:CRW_DW_WORDS];
    lane_head_live_d  = valid_d[head] & committed_d[head] & ~dead_d[head];
    lane_head_empty_d = empty_d[head];
    lane_head_dv_d    = dv_d[head];
    lane_head_fdone_d = fdone_d[head*CRW_DW_WORDS+:CRW_DW_WORDS];
    lane_head_fripe_d = fripe_d[head*CRW_DW_WORDS+:CRW_DW_WORDS];
    lane_head_fown_d  = fown_d[head*CRW_DW_WORDS+:CRW_DW_WORDS];
    lane_head_slot_d  = {{DEPTH - 1{1'b0}}, 1'b1} << head;
    lane_next_done_d  = done_d[second*CRW_DW_WORDS+:CRW_DW_WORDS];
    lane_next_ok_d    = valid_d[second] & committed_d[second] & ~dead_d[second] & ~empty_d[second]
                        & dv_d[second] & (kind_d[second*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE);
    lane_next_fdone_d = fdone_d[second*CRW_DW_WORDS+:CRW_DW_WORDS];
    lane_next_fripe_d = fripe_d[second*CRW_DW_WORDS+:CRW_DW_WORDS];
  end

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
      wo_head_mask_q <= {DW_BYTES{1'b0}};
      wo_head_func_q <= {CRW_AMO_FN_W{1'b0}};
      wo_head_freg_q <= {CRW_DW_WORDS{1'b0}};
      wo_next_mask_q <= {DW_BYTES{1'b0}};
      wo_next_freg_q <= {CRW_DW_WORDS{1'b0}};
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
      wo_head_mask_q <= wo_head_mask_d;
      wo_head_func_q <= wo_head_func_d;
      wo_head_freg_q <= wo_head_freg_d;
      wo_next_mask_q <= wo_next_mask_d;
      wo_next_freg_q <= wo_next_freg_d;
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
    data_q         <= data_d;
    wo_head_data_q <= wo_head_data_d;
    wo_next_data_q <= wo_next_data_d;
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
