// ============================================================================
// crw_stb_props.sv : Proved store-buffer properties for simulation
// ============================================================================

module crw_stb_props (
    input logic        clk,
    input logic        rst_ni,
    input logic        alloc_valid_is,
    input logic        alloc_two_is,
    input logic [5:0]  alloc_tag_is,
    input logic [1:0]  alloc_kind_is,
    input logic [13:0] alloc_dwaddr_is,
    input logic [7:0]  alloc_mask0_is,
    input logic [7:0]  alloc_mask1_is,
    input logic [1:0]  alloc_off_is,
    input logic [2:0]  alloc_idx_is,
    input logic [3:0]  stb_head_ptr,
    input logic [3:0]  stb_tail_ptr,
    input logic [1:0]  stb_room,
    input logic        stb_empty,
    input logic        sd_valid,
    input logic [5:0]  sd_tag,
    input logic [31:0] sd_data,
    input logic        kill_valid_bk,
    input logic [2:0]  kill_idx_bk,
    input logic        kill_two_bk,
    input logic        cmt_valid,
    input logic [5:0]  cmt_tag,
    input logic        sq_valid,
    input logic [5:0]  sq_from,
    input logic [1:0]  st_valid_is,
    input logic [13:0] st_dwaddr_is,
    input logic [63:0] st_wdata_is,
    input logic [7:0]  st_wmask_is,
    input logic [1:0]  st_kind_is,
    input logic        st_full,
    input logic [1:0]  st_gnt_is,
    input logic [1:0]  st_fill_is,
    input logic [1:0]  st_ripe_is,
    input logic [1:0]  st_freg_is,
    input logic [1:0]  st_wo_freg_is,
    input logic [1:0]  st_fwait_is,
    input logic [15:0] st_frel_is,
    input logic [1:0]  nx_valid_is,
    input logic [13:0] nx_dwaddr_is,
    input logic [63:0] nx_wdata_is,
    input logic [7:0]  nx_wmask_is,
    input logic [1:0]  nx_gnt_is,
    input logic [1:0]  nx_fill_is,
    input logic [1:0]  nx_freg_is,
    input logic [7:0]  pf_valid_is,
    input logic [55:0] pf_dwaddr_is,
    input logic [7:0]  pf_freg_is,
    input logic        pass_valid_bk,
    input logic [2:0]  pass_idx_bk,
    input logic        pass_two_bk,
    input logic [3:0]  cmt_ptr_q,
    input logic [7:0]  valid_q,
    input logic [7:0]  committed_q,
    input logic [7:0]  empty_q,
    input logic [15:0] done_q,
    input logic [63:0] mask_q,
    input logic [111:0] dwaddr_q,
    input logic [15:0] kind_q,
    input logic [15:0] fdone_q,
    input logic [15:0] fown_q,
    input logic [15:0] freg_q,
    input logic [15:0] own_now,
    input logic [15:0] freg_now,
    input logic [15:0] fill_gnt,
    input logic        merge,
    input logic [2:0]  cmt_idx_q,
    input logic [2:0]  last_idx_q,
    input logic        second_leaves
);

  `include "crw_chk_reset.svh"

  localparam logic [1:0] KIND_STORE = 2'd0;
  localparam logic [1:0] KIND_LR    = 2'd1;
  localparam logic [1:0] KIND_AMO   = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  // The synchronized reset is unknown until the clock has run, so only a
  // released reset enables the assertions.
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic at_or_after(input logic [5:0] tag, input logic [5:0] from);
    logic [5:0] distance;
    distance = tag - from;
    return !distance[5];
  endfunction

  // ==========================================================================
  // Reference buffer
  // ==========================================================================

  // One record per slot, kept from the hart's calls alone. The byte shadow
  // holds, for each of the eight bytes of one word, the value of the youngest
  // committed store to it until the store lane has written that value.
  logic [3:0]  tail_q;
  logic [3:0]  cmt_q;
  logic [7:0]  slot_valid_q;
  logic [7:0]  slot_cmt_q;
  logic [7:0]  slot_dead_q;
  logic [7:0]  slot_dv_q;
  logic [7:0]  slot_store_q;
  logic [7:0]  slot_pass_q;
  logic [5:0]  slot_tag_q    [0:7];
  logic [1:0]  slot_off_q    [0:7];
  logic [13:0] slot_dwaddr_q [0:7];
  logic [7:0]  slot_mask_q   [0:7];
  logic [31:0] slot_data_q   [0:7];

  logic        watch_valid_q;
  logic [13:0] watch_dwaddr_q;
  logic [7:0]  pending_q;
  logic [7:0]  last_byte_q   [0:7];
  logic [7:0]  passed_q      [0:7];

  logic [2:0]  cmt_idx;
  logic [2:0]  cmt_next;
  logic        cmt_first;
  logic        cmt_second;
  logic [7:0]  killing;
  logic [7:0]  waiting;

  always_comb begin
    cmt_idx  = cmt_q[2:0];
    cmt_next = cmt_idx + 3'd1;
    killing  = '0;
    if (kill_valid_bk) begin
      killing[kill_idx_bk] = 1'b1;
      if (kill_two_bk) killing[kill_idx_bk+3'd1] = 1'b1;
    end
    cmt_first  = cmt_valid && cmt_q != tail_q && slot_valid_q[cmt_idx] && !slot_cmt_q[cmt_idx] &&
                 !slot_dead_q[cmt_idx] && !killing[cmt_idx] && slot_tag_q[cmt_idx] == cmt_tag;
    cmt_second = cmt_first && 4'(cmt_q + 4'd1) != tail_q && slot_valid_q[cmt_next] &&
                 !slot_cmt_q[cmt_next] && slot_tag_q[cmt_next] == cmt_tag;
    waiting    = '0;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) < 4'(cmt_q - stb_head_ptr)) waiting[stb_head_ptr[2:0]+3'(k)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q         <= '0;
      cmt_q          <= '0;
      slot_valid_q   <= '0;
      slot_cmt_q     <= '0;
      slot_dead_q    <= '0;
      slot_dv_q      <= '0;
      slot_store_q   <= '0;
      slot_pass_q    <= '0;
      watch_valid_q  <= 1'b0;
      watch_dwaddr_q <= '0;
      pending_q      <= '0;
    end else begin
      logic [7:0] valid;
      logic [7:0] cmt;
      logic [7:0] pending;
      logic [3:0] squashed;
      logic       alloc_squashed;
      logic       watch_valid;
      logic [13:0] watch_dwaddr;

      valid   = slot_valid_q;
      cmt     = slot_cmt_q;
      pending = pending_q;

      // store data
      for (int i = 0; i < 8; i++) begin
        if (sd_valid && slot_valid_q[i] && !slot_cmt_q[i] && !slot_dv_q[i] &&
            slot_tag_q[i] == sd_tag) begin
          slot_dv_q[i]   <= 1'b1;
          slot_data_q[i] <= sd_data;
        end
      end
      slot_dead_q <= slot_dead_q | (killing & slot_valid_q & ~slot_cmt_q);
      if (pass_valid_bk) begin
        slot_pass_q[pass_idx_bk] <= 1'b1;
        if (pass_two_bk) slot_pass_q[pass_idx_bk+3'd1] <= 1'b1;
      end

      // bytes drained by the store lane, the head's and the second's
      for (int k = 0; k < 8; k++) begin
        if (watch_valid_q && st_kind_is == KIND_STORE && st_dwaddr_is == watch_dwaddr_q &&
            st_wmask_is[k] && st_valid_is[k/4] && st_gnt_is[k/4] &&
            st_wdata_is[k*8+:8] == last_byte_q[k]) begin
          pending[k] = 1'b0;
        end
        if (watch_valid_q && nx_dwaddr_is == watch_dwaddr_q && nx_wmask_is[k] &&
            nx_valid_is[k/4] && nx_gnt_is[k/4] && nx_wdata_is[k*8+:8] == last_byte_q[k]) begin
          pending[k] = 1'b0;
        end
      end

      // commit; the first committed store picks the watched word
      watch_valid  = watch_valid_q;
      watch_dwaddr = watch_dwaddr_q;
      for (int e = 0; e < 2; e++) begin
        logic [2:0] idx;
        idx = e ? cmt_next : cmt_idx;
        if ((e ? cmt_second : cmt_first)) begin
          cmt[idx] = 1'b1;
          if (slot_store_q[idx]) begin
            if (!watch_valid) begin
              watch_valid  = 1'b1;
              watch_dwaddr = slot_dwaddr_q[idx];
            end
            if (slot_dwaddr_q[idx] == watch_dwaddr) begin
              for (int k = 0; k < 8; k++) begin
                if (slot_mask_q[idx][k]) begin
                  logic [1:0] lane;
                  lane           = 2'(k) - slot_off_q[idx];
                  pending[k]     = 1'b1;
                  last_byte_q[k] <= slot_data_q[idx][lane*8+:8];
                end
              end
            end
          end
        end
      end
      watch_valid_q  <= watch_valid;
      watch_dwaddr_q <= watch_dwaddr;
      pending_q      <= pending;
      cmt_q          <= cmt_q + 4'(cmt_first) + 4'(cmt_second);

      // squash of the uncommitted young end
      squashed = '0;
      for (int i = 0; i < 8; i++) begin
        if (sq_valid && valid[i] && !cmt[i] && at_or_after(slot_tag_q[i], sq_from)) begin
          valid[i] = 1'b0;
          squashed = squashed + 4'd1;
        end
      end
      alloc_squashed = sq_valid && at_or_after(alloc_tag_is, sq_from);

      // allocation
      if (alloc_valid_is) begin
        for (int e = 0; e < 2; e++) begin
          if (e == 0 || alloc_two_is) begin
            logic [2:0] idx;
            idx = alloc_idx_is + 3'(e);
            valid[idx] = !alloc_squashed;
            cmt[idx]   = 1'b0;
            slot_dead_q[idx]   <= 1'b0;
            slot_pass_q[idx]   <= 1'b0;
            slot_dv_q[idx]     <= alloc_kind_is == KIND_LR ||
                                  (sd_valid && sd_tag == alloc_tag_is);
            slot_data_q[idx]   <= sd_data;
            slot_store_q[idx]  <= alloc_kind_is == KIND_STORE;
            slot_tag_q[idx]    <= alloc_tag_is;
            slot_off_q[idx]    <= alloc_off_is;
            slot_dwaddr_q[idx] <= alloc_dwaddr_is + 14'(e);
            slot_mask_q[idx]   <= e ? alloc_mask1_is : alloc_mask0_is;
          end
        end
      end
      tail_q <= tail_q + (alloc_valid_is && !alloc_squashed ? (alloc_two_is ? 4'd2 : 4'd1) : 4'd0)
                - squashed;

      slot_valid_q <= valid;
      slot_cmt_q   <= cmt;
    end
  end

  // ---------------------------------------------------------------- drain order
  // A byte written by the store lane must be the value of a committed store to
  // that byte that is still in the buffer, and no older value of the byte may
  // follow it. The search takes the oldest matching slot, so that a value
  // repeated by several stores cannot make a correct drain fail. Drain 0 is
  // the head and drain 1 the second entry, which never write one word in the
  // same cycle.
  logic [7:0] drained      [0:1];
  logic [7:0] drain_found  [0:1];
  logic [7:0] drain_passed [0:7];

  function automatic logic [7:0] slot_byte(input logic [2:0] slot, input int position);
    logic [1:0] lane;
    lane = 2'(position) - slot_off_q[slot];
    return slot_data_q[slot][lane*8+:8];
  endfunction

  always_comb begin
    for (int i = 0; i < 8; i++) drain_passed[i] = '0;
    for (int d = 0; d < 2; d++) begin
      logic [13:0] dwaddr;
      logic [63:0] data;
      dwaddr = d ? nx_dwaddr_is : st_dwaddr_is;
      data   = d ? nx_wdata_is : st_wdata_is;
      for (int k = 0; k < 8; k++) begin
        logic open;
        drained[d][k]     = d ? nx_wmask_is[k] && nx_valid_is[k/4] && nx_gnt_is[k/4]
                              : st_kind_is == KIND_STORE && st_wmask_is[k] && st_valid_is[k/4] &&
                                st_gnt_is[k/4];
        drain_found[d][k] = 1'b0;
        open              = drained[d][k];
        for (int p = 0; p < 8; p++) begin
          logic [2:0] slot;
          slot = stb_head_ptr[2:0] + 3'(p);
          if (open && waiting[slot] && slot_store_q[slot] && slot_dwaddr_q[slot] == dwaddr &&
              slot_mask_q[slot][k] && !passed_q[slot][k]) begin
            drain_passed[slot][k] = 1'b1;
            if (slot_byte(slot, k) == data[k*8+:8]) begin
              drain_found[d][k] = 1'b1;
              open              = 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < 8; i++) passed_q[i] <= '0;
    end else begin
      for (int i = 0; i < 8; i++) begin
        if ((cmt_first && 3'(i) == cmt_idx) || (cmt_second && 3'(i) == cmt_next)) begin
          passed_q[i] <= '0;
        end else begin
          passed_q[i] <= passed_q[i] | drain_passed[i];
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [2:0] head_idx;
  assign head_idx = stb_head_ptr[2:0];

  // ---------------------------------------------------------------- pointers
  p_tail:       assert property (stb_tail_ptr == tail_q && alloc_idx_is == tail_q[2:0]);
  p_order:      assert property (4'(cmt_q - stb_head_ptr) <= 4'(tail_q - stb_head_ptr) &&
                                 4'(tail_q - stb_head_ptr) <= 4'd8);
  p_commit_ptr: assert property (cmt_ptr_q == cmt_q);
  p_occupancy:  assert property (stb_empty == (stb_tail_ptr == stb_head_ptr) &&
                                 st_full == (4'(stb_tail_ptr - stb_head_ptr) == 4'd8) &&
                                 stb_room[0] == (4'(stb_tail_ptr - stb_head_ptr) < 4'd8) &&
                                 stb_room[1] == (4'(stb_tail_ptr - stb_head_ptr) < 4'd7));

  // ---------------------------------------------------------------- committed entries stay
  p_committed_kept: assert property ((waiting & ~(valid_q & committed_q)) == 8'h00);

  // ---------------------------------------------------------------- store lane
  p_lane_live:  assert property (st_valid_is != 2'b00 |->
                                 waiting[head_idx] && slot_valid_q[head_idx] &&
                                 !slot_dead_q[head_idx] && slot_dv_q[head_idx]);

  // ---------------------------------------------------------------- fill-ahead candidates
  // A candidate shown is a live store behind the head that has passed its
  // check and is not dead.
  logic [3:0] pf_passed;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      logic [2:0] idx;
      idx          = head_idx + 3'(c + 1);
      pf_passed[c] = 4'(c + 1) < 4'(tail_q - stb_head_ptr) && slot_valid_q[idx] &&
                     slot_store_q[idx] && !slot_dead_q[idx] && (slot_pass_q[idx] || slot_cmt_q[idx]);
    end
  end

  for (genvar c = 0; c < 4; c++) begin : g_cand
    p_pf_record: assert property (pf_valid_is[c*2+:2] != 2'b00 |-> pf_passed[c]);
  end

  // ---------------------------------------------------------------- lane seen by the crossbar
  // Each property is one of the lane assumptions of the crossbar proof for
  // one hart. An AMO is tracked from the first cycle it is shown, because the
  // crossbar fills only a half that is shown.
  logic        leave;
  logic        head_act_q;
  logic [13:0] head_addr_q;
  logic [1:0]  head_kind_q;
  logic [7:0]  head_mask_q;
  logic [1:0]  head_half_q;
  logic        atom_phase_q;
  logic        atom_half_q;
  logic [13:0] st_dwaddr_q;
  logic [1:0]  st_kind_q;
  logic [1:0]  st_wait_q;
  logic [1:0]  st_done_q;

  assign leave = st_gnt_is != 2'b00 && (st_valid_is & ~st_gnt_is) == 2'b00;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_act_q   <= 1'b0;
      head_addr_q  <= '0;
      head_kind_q  <= '0;
      head_mask_q  <= '0;
      head_half_q  <= '0;
      atom_phase_q <= 1'b0;
      atom_half_q  <= 1'b0;
      st_dwaddr_q  <= '0;
      st_kind_q    <= '0;
      st_wait_q    <= '0;
      st_done_q    <= '0;
    end else begin
      if (leave) begin
        head_act_q  <= 1'b0;
      end else if (st_valid_is != 2'b00) begin
        head_act_q  <= 1'b1;
        head_addr_q <= st_dwaddr_is;
        head_kind_q <= st_kind_is;
        head_mask_q <= st_wmask_is;
        head_half_q <= st_valid_is;
      end
      atom_phase_q <= (atom_phase_q || (st_kind_is == KIND_AMO && st_valid_is != 2'b00)) &&
                      st_gnt_is == 2'b00;
      if (!atom_phase_q) atom_half_q <= st_valid_is[1];
      st_wait_q <= st_kind_is == KIND_STORE ? st_valid_is & ~st_gnt_is : 2'b00;
      for (int e = 0; e < 2; e++) begin
        st_done_q[e] <= (st_done_q[e] || st_gnt_is[e]) && st_valid_is[1-e] && !st_gnt_is[1-e];
      end
      st_dwaddr_q <= st_dwaddr_is;
      st_kind_q   <= st_kind_is;
    end
  end

  p_head_kept:   assert property (head_act_q && st_valid_is != 2'b00 |->
                                  st_dwaddr_is == head_addr_q && st_kind_is == head_kind_q &&
                                  (st_wmask_is & head_mask_q) == head_mask_q &&
                                  (head_kind_q == KIND_STORE || st_valid_is == head_half_q));
  p_amo_kept:    assert property (atom_phase_q |->
                                  st_dwaddr_is == st_dwaddr_q && st_kind_is == KIND_AMO &&
                                  !st_valid_is[!atom_half_q]);
  p_head_waits:  assert property (st_wait_q != 2'b00 |->
                                  (st_wait_q & ~st_valid_is) == 2'b00 &&
                                  st_dwaddr_is == st_dwaddr_q && st_kind_is == st_kind_q);
  p_head_once:   assert property ((st_valid_is & st_done_q) == 2'b00);
  p_head_single: assert property (st_kind_is != KIND_STORE |-> st_valid_is != 2'b11);
  p_head_fill:   assert property ((st_ripe_is & ~st_fill_is) == 2'b00 &&
                                  (st_fill_is == 2'b00 || st_kind_is == KIND_STORE ||
                                   st_kind_is == KIND_AMO));
  p_nx_last:     assert property (nx_valid_is != 2'b00 |-> st_kind_is == KIND_STORE && ^st_valid_is);

  // ---------------------------------------------------------------- second entry
  logic [2:0] second_idx;
  logic [1:0] bare [0:7];

  always_comb begin
    second_idx = head_idx + 3'd1;
    for (int i = 0; i < 8; i++) begin
      bare[i] = {mask_q[i*8+4+:4] == 4'h0, mask_q[i*8+:4] == 4'h0};
    end
  end

  p_nx_slot:     assert property (nx_valid_is != 2'b00 |->
                                  waiting[head_idx] && waiting[second_idx] &&
                                  slot_store_q[head_idx] && slot_store_q[second_idx] &&
                                  !slot_dead_q[head_idx] && !slot_dead_q[second_idx] &&
                                  !empty_q[head_idx] && !empty_q[second_idx] &&
                                  slot_dv_q[second_idx] &&
                                  nx_dwaddr_is == dwaddr_q[second_idx*14+:14] &&
                                  nx_wmask_is == mask_q[second_idx*8+:8]);
  p_nx_halves:   assert property ((nx_valid_is & (bare[second_idx] | done_q[second_idx*2+:2])) == 2'b00);

  // ---------------------------------------------------------------- fill ownership
  // The two oldest halves in the window that need a register at a bank own
  // one, as in the lane task of the store-buffer proofs.
  logic [15:0] need_ref;
  logic [15:0] owner_ref;

  always_comb begin
    logic        run;
    logic [15:0] first;
    need_ref  = '0;
    owner_ref = '0;
    first     = '0;
    run       = 1'b1;
    for (int p = 0; p < 5; p++) begin
      logic [2:0] slot;
      logic       may;
      logic [1:0] kind;
      slot = head_idx + 3'(p);
      kind = kind_q[slot*2+:2];
      if (4'(p) >= 4'(tail_q - stb_head_ptr)) run = 1'b0;
      if (p == 0) begin
        may = run && !slot_dead_q[slot] && !empty_q[slot] &&
              ((slot_cmt_q[slot] && kind != KIND_LR) || (slot_pass_q[slot] && slot_store_q[slot]));
      end else begin
        run = run && (empty_q[slot] ||
                      (!slot_dead_q[slot] && (slot_pass_q[slot] || slot_cmt_q[slot]) &&
                       slot_store_q[slot]));
        may = run && !empty_q[slot];
      end
      for (int e = 0; e < 2; e++) begin
        logic [3:0] bytes;
        bytes = mask_q[slot*8+e*4+:4];
        first[slot*2+e] = may && !done_q[slot*2+e] &&
                          ((bytes != 4'h0 && (kind == KIND_AMO ||
                                              (kind == KIND_STORE && bytes != 4'hf))) ||
                           fdone_q[slot*2+e]);
      end
    end
    for (int p = 0; p < 5; p++) begin
      logic [2:0] slot;
      slot = head_idx + 3'(p);
      for (int e = 0; e < 2; e++) begin
        logic shadowed;
        shadowed = 1'b0;
        for (int q = 0; q < p; q++) begin
          logic [2:0] other;
          other = head_idx + 3'(q);
          if (first[other*2+e] && dwaddr_q[other*14+:14] == dwaddr_q[slot*14+:14]) shadowed = 1'b1;
        end
        need_ref[slot*2+e] = first[slot*2+e] && !shadowed;
      end
    end
    for (int p = 0; p < 5; p++) begin
      logic [2:0] slot;
      slot = head_idx + 3'(p);
      for (int e = 0; e < 2; e++) begin
        int older;
        older = 0;
        for (int q = 0; q < p; q++) begin
          logic [2:0] other;
          other = head_idx + 3'(q);
          if (need_ref[other*2+e] && dwaddr_q[other*14+:2] == dwaddr_q[slot*14+:2]) older++;
        end
        owner_ref[slot*2+e] = need_ref[slot*2+e] && older < 2;
      end
    end
  end

  p_own_oldest:  assert property (own_now == owner_ref);

  // ---------------------------------------------------------------- registers holding a fill
  logic [15:0] fill_held;

  always_comb begin
    fill_held = '0;
    for (int i = 0; i < 16; i++) begin
      if (fdone_q[i] && fown_q[i]) begin
        fill_held[{dwaddr_q[(i/2)*14+:2], 1'(i % 2), freg_q[i]}] = 1'b1;
      end
    end
  end

  // A FILL of the head, of a candidate or a MERGE of the second uses the
  // register that the half owns. A candidate asks with a register held since
  // the cycle before, or with one taken now that holds no fill at its bank.
  for (genvar e = 0; e < 2; e++) begin : g_lane_reg
    p_head_owns:  assert property (st_valid_is[e] && !st_fill_is[e] &&
                                   (st_kind_is == KIND_AMO ||
                                    (st_kind_is == KIND_STORE && st_wmask_is[e*4+:4] != 4'hf))
                                   |-> own_now[head_idx*2+e] && st_freg_is[e] == freg_now[head_idx*2+e]);
    p_head_holds: assert property (st_fill_is[e] |-> fdone_q[head_idx*2+e] && own_now[head_idx*2+e] &&
                                                     st_freg_is[e] == freg_q[head_idx*2+e]);
    p_nx_holds:   assert property (nx_valid_is[e] && nx_fill_is[e]
                                   |-> fdone_q[second_idx*2+e] && own_now[second_idx*2+e] &&
                                       nx_freg_is[e] == freg_q[second_idx*2+e]);

    for (genvar c = 0; c < 4; c++) begin : g_cand
      logic [2:0] slot;
      assign slot = head_idx + 3'(c + 1);

      p_cand_owns: assert property (pf_valid_is[c*2+e]
                                    |-> own_now[slot*2+e] && !fdone_q[slot*2+e] &&
                                        pf_freg_is[c*2+e] == freg_now[slot*2+e] &&
                                        pf_dwaddr_is[c*14+:14] == dwaddr_q[slot*14+:14]);
      p_cand_kept: assert property (pf_valid_is[c*2+e] && fown_q[slot*2+e]
                                    |-> freg_now[slot*2+e] == freg_q[slot*2+e]);
      p_cand_take: assert property (pf_valid_is[c*2+e] && !fown_q[slot*2+e]
                                    |-> !fill_held[{dwaddr_q[slot*14+:2], 1'(e), freg_now[slot*2+e]}]);
    end
  end

  // ---------------------------------------------------------------- head FILL wait and release
  logic [1:0]  head_needs;
  logic [1:0]  fwait_now;
  logic [1:0]  fwait_q;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      head_needs[e] = st_kind_is == KIND_AMO || (st_kind_is == KIND_STORE && st_wmask_is[e*4+:4] != 4'hf);
      fwait_now[e]  = st_valid_is[e] && head_needs[e] && !st_fill_is[e] && st_fwait_is[e];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) fwait_q <= 2'b00;
    else         fwait_q <= fwait_now;
  end

  p_rel_held:   assert property ((st_frel_is & ~fill_held) == 16'h0000);
  p_fwait_once: assert property ((fwait_q & st_wait_q & fwait_now) == 2'b00);
  p_wo_reg:     assert property ((st_ripe_is & (st_wo_freg_is ^ st_freg_is)) == 2'b00);

  for (genvar e = 0; e < 2; e++) begin : g_release
    p_rel_fill:  assert property (st_valid_is[e] && head_needs[e] && !st_fill_is[e] && !st_fwait_is[e]
                                  |-> !st_frel_is[{st_dwaddr_is[1:0], 1'(e), st_freg_is[e]}]);
    p_rel_write: assert property (st_valid_is[e] && st_fill_is[e]
                                  |-> !st_frel_is[{st_dwaddr_is[1:0], 1'(e), st_freg_is[e]}]);
    p_rel_nx:    assert property (nx_valid_is[e] && nx_fill_is[e]
                                  |-> !st_frel_is[{nx_dwaddr_is[1:0], 1'(e), nx_freg_is[e]}]);

    for (genvar c = 0; c < 4; c++) begin : g_cand
      p_rel_cand: assert property (pf_valid_is[c*2+e]
                                   |-> !st_frel_is[{pf_dwaddr_is[c*14+:2], 1'(e), pf_freg_is[c*2+e]}]);
    end
  end

  for (genvar i = 0; i < 16; i++) begin : g_own
    p_own_kept:  assert property (fdone_q[i] && own_now[i] |-> freg_now[i] == freg_q[i]);
    p_fill_live: assert property (fdone_q[i] |-> valid_q[i/2] && !empty_q[i/2] && !done_q[i] && fown_q[i]);

    for (genvar k = i + 2; k < 16; k += 2) begin : g_pair
      p_own_unique: assert property (!(own_now[i] && own_now[k] &&
                                       dwaddr_q[(i/2)*14+:2] == dwaddr_q[(k/2)*14+:2] &&
                                       freg_now[i] == freg_now[k]));
    end
  end

  // ---------------------------------------------------------------- merge hand-over
  logic [1:0] hand_q;
  logic [1:0] hand_reg_q;
  logic [2:0] hand_to_q;
  logic [2:0] hand_from_q;
  logic       merged_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hand_q      <= '0;
      hand_reg_q  <= '0;
      hand_to_q   <= '0;
      hand_from_q <= '0;
      merged_q    <= 1'b0;
    end else begin
      merged_q    <= merge;
      hand_to_q   <= last_idx_q;
      hand_from_q <= cmt_idx_q;
      for (int e = 0; e < 2; e++) begin
        logic from_holds;
        logic to_holds;
        from_holds    = (fdone_q[cmt_idx_q*2+e] || fill_gnt[cmt_idx_q*2+e]) && own_now[cmt_idx_q*2+e];
        to_holds      = (fdone_q[last_idx_q*2+e] || fill_gnt[last_idx_q*2+e]) &&
                        own_now[last_idx_q*2+e];
        hand_q[e]     <= merge && from_holds && !to_holds;
        hand_reg_q[e] <= freg_now[cmt_idx_q*2+e];
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_hand
    p_hand_over:  assert property (hand_q[e] |-> fdone_q[hand_to_q*2+e] &&
                                                 freg_q[hand_to_q*2+e] == hand_reg_q[e]);
    p_hand_clear: assert property (merged_q |-> !fdone_q[hand_from_q*2+e]);
  end

  // ---------------------------------------------------------------- committed bytes
  p_byte_kept:  assert property (stb_head_ptr == cmt_q |-> pending_q == 8'h00);
  p_byte_order: assert property ((drained[0] & ~drain_found[0]) == 8'h00 &&
                                 (drained[1] & ~drain_found[1]) == 8'h00);

endmodule

bind crw_stb crw_stb_props u_stb_props (
    .clk            (clk),
    .rst_ni         (rst_ni),
    .alloc_valid_is (alloc_valid_is),
    .alloc_two_is   (alloc_two_is),
    .alloc_tag_is   (alloc_tag_is),
    .alloc_kind_is  (alloc_kind_is),
    .alloc_dwaddr_is(alloc_dwaddr_is),
    .alloc_mask0_is (alloc_mask0_is),
    .alloc_mask1_is (alloc_mask1_is),
    .alloc_off_is   (alloc_off_is),
    .alloc_idx_is   (alloc_idx_is),
    .stb_head_ptr   (stb_head_ptr),
    .stb_tail_ptr   (stb_tail_ptr),
    .stb_room       (stb_room),
    .stb_empty      (stb_empty),
    .sd_valid       (sd_valid),
    .sd_tag         (sd_tag),
    .sd_data        (sd_data),
    .kill_valid_bk  (kill_valid_bk),
    .kill_idx_bk    (kill_idx_bk),
    .kill_two_bk    (kill_two_bk),
    .cmt_valid      (cmt_valid),
    .cmt_tag        (cmt_tag),
    .sq_valid       (sq_valid),
    .sq_from        (sq_from),
    .st_valid_is    (st_valid_is),
    .st_dwaddr_is   (st_dwaddr_is),
    .st_wdata_is    (st_wdata_is),
    .st_wmask_is    (st_wmask_is),
    .st_kind_is     (st_kind_is),
    .st_full        (st_full),
    .st_gnt_is      (st_gnt_is),
    .st_fill_is     (st_fill_is),
    .st_ripe_is     (st_ripe_is),
    .st_freg_is     (st_freg_is),
    .st_wo_freg_is  (st_wo_freg_is),
    .st_fwait_is    (st_fwait_is),
    .st_frel_is     (st_frel_is),
    .nx_valid_is    (nx_valid_is),
    .nx_dwaddr_is   (nx_dwaddr_is),
    .nx_wdata_is    (nx_wdata_is),
    .nx_wmask_is    (nx_wmask_is),
    .nx_gnt_is      (nx_gnt_is),
    .nx_fill_is     (nx_fill_is),
    .nx_freg_is     (nx_freg_is),
    .pf_valid_is    (pf_valid_is),
    .pf_dwaddr_is   (pf_dwaddr_is),
    .pf_freg_is     (pf_freg_is),
    .pass_valid_bk  (pass_valid_bk),
    .pass_idx_bk    (pass_idx_bk),
    .pass_two_bk    (pass_two_bk),
    .cmt_ptr_q      (cmt_ptr_q),
    .valid_q        (valid_q),
    .committed_q    (committed_q),
    .empty_q        (empty_q),
    .done_q         (done_q),
    .mask_q         (mask_q),
    .dwaddr_q       (dwaddr_q),
    .kind_q         (kind_q),
    .fdone_q        (fdone_q),
    .fown_q         (fown_q),
    .freg_q         (freg_q),
    .own_now        (own_now),
    .freg_now       (freg_now),
    .fill_gnt       (fill_gnt),
    .merge          (merge),
    .cmt_idx_q      (cmt_idx),
    .last_idx_q     (last_idx_q),
    .second_leaves  (second_leaves)
);
