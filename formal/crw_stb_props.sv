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
    input logic [3:0]  pf_valid_is,
    input logic [27:0] pf_dwaddr_is,
    input logic [15:0] pf_wmask_is,
    input logic [3:0]  cmt_ptr_q,
    input logic [7:0]  valid_q,
    input logic [7:0]  committed_q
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

      // bytes drained by the store lane
      for (int k = 0; k < 8; k++) begin
        if (watch_valid_q && st_kind_is == KIND_STORE && st_dwaddr_is == watch_dwaddr_q &&
            st_wmask_is[k] && st_valid_is[k/4] && st_gnt_is[k/4] &&
            st_wdata_is[k*8+:8] == last_byte_q[k]) begin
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
  // repeated by several stores cannot make a correct drain fail.
  logic [7:0] drained;
  logic [7:0] drain_found;
  logic [7:0] drain_passed [0:7];

  function automatic logic [7:0] slot_byte(input logic [2:0] slot, input int position);
    logic [1:0] lane;
    lane = 2'(position) - slot_off_q[slot];
    return slot_data_q[slot][lane*8+:8];
  endfunction

  always_comb begin
    for (int i = 0; i < 8; i++) drain_passed[i] = '0;
    for (int k = 0; k < 8; k++) begin
      logic open;
      drained[k]     = st_kind_is == KIND_STORE && st_wmask_is[k] && st_valid_is[k/4] &&
                       st_gnt_is[k/4];
      drain_found[k] = 1'b0;
      open           = drained[k];
      for (int p = 0; p < 8; p++) begin
        logic [2:0] slot;
        slot = stb_head_ptr[2:0] + 3'(p);
        if (open && waiting[slot] && slot_store_q[slot] && slot_dwaddr_q[slot] == st_dwaddr_is &&
            slot_mask_q[slot][k] && !passed_q[slot][k]) begin
          drain_passed[slot][k] = 1'b1;
          if (slot_byte(slot, k) == st_wdata_is[k*8+:8]) begin
            drain_found[k] = 1'b1;
            open           = 1'b0;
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
  logic [1:0] pf_plain;

  always_comb begin
    logic run;
    run = 1'b1;
    for (int c = 0; c < 2; c++) begin
      logic [2:0] idx;
      idx         = head_idx + 3'(c + 1);
      run         = run && waiting[idx] && slot_valid_q[idx] && slot_store_q[idx] &&
                    !slot_dead_q[idx];
      pf_plain[c] = run;
    end
  end

  p_pf_record:  assert property ((pf_valid_is[1:0] == 2'b00 || pf_plain[0]) &&
                                 (pf_valid_is[3:2] == 2'b00 || pf_plain[1]));
  p_pf_step:    assert property (pf_valid_is[1:0] != 2'b00 |=>
                                 stb_head_ptr == $past(stb_head_ptr) ||
                                 stb_head_ptr == 4'($past(stb_head_ptr) + 4'd1));

  // ---------------------------------------------------------------- lane seen by the crossbar
  // The records are those the crossbar proof keeps for one hart, so each
  // property is one of its lane assumptions. An AMO is tracked from the first
  // cycle it is shown, because the crossbar fills only a half that is shown.
  logic        leave;
  logic        head_act_q;
  logic [13:0] head_addr_q;
  logic [1:0]  head_kind_q;
  logic [7:0]  head_mask_q;
  logic [1:0]  head_half_q;
  logic        head_grow_q;
  logic [1:0]  cand_act_q;
  logic [13:0] cand_addr_q [0:1];
  logic [7:0]  cand_mask_q [0:1];
  logic [1:0]  cand_grow_q;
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
      head_grow_q  <= 1'b1;
      cand_act_q   <= '0;
      cand_addr_q  <= '{default: '0};
      cand_mask_q  <= '{default: '0};
      cand_grow_q  <= '1;
      atom_phase_q <= 1'b0;
      atom_half_q  <= 1'b0;
      st_dwaddr_q  <= '0;
      st_kind_q    <= '0;
      st_wait_q    <= '0;
      st_done_q    <= '0;
    end else begin
      head_grow_q    <= pf_valid_is == 4'b0000;
      cand_grow_q[0] <= pf_valid_is[3:2] == 2'b00;
      cand_grow_q[1] <= 1'b1;
      if (leave) begin
        head_act_q     <= pf_valid_is[1:0] != 2'b00;
        head_addr_q    <= pf_dwaddr_is[13:0];
        head_kind_q    <= KIND_STORE;
        head_mask_q    <= pf_wmask_is[7:0];
        head_half_q    <= pf_valid_is[1:0];
        cand_act_q     <= {1'b0, pf_valid_is[3:2] != 2'b00};
        cand_addr_q[0] <= pf_dwaddr_is[27:14];
        cand_mask_q[0] <= pf_wmask_is[15:8];
        head_grow_q    <= pf_valid_is[3:2] == 2'b00;
        cand_grow_q[0] <= 1'b1;
      end else begin
        if (st_valid_is != 2'b00) begin
          head_act_q  <= 1'b1;
          head_addr_q <= st_dwaddr_is;
          head_kind_q <= st_kind_is;
          head_mask_q <= st_wmask_is;
          head_half_q <= st_valid_is;
        end
        for (int c = 0; c < 2; c++) begin
          cand_act_q[c]  <= pf_valid_is[c*2+:2] != 2'b00;
          cand_addr_q[c] <= pf_dwaddr_is[c*14+:14];
          cand_mask_q[c] <= pf_wmask_is[c*8+:8];
        end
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
  p_cand0_kept:  assert property (cand_act_q[0] |->
                                  pf_valid_is[1:0] != 2'b00 && pf_dwaddr_is[13:0] == cand_addr_q[0] &&
                                  (pf_wmask_is[7:0] & cand_mask_q[0]) == cand_mask_q[0]);
  p_cand1_kept:  assert property (cand_act_q[1] |->
                                  pf_valid_is[3:2] != 2'b00 && pf_dwaddr_is[27:14] == cand_addr_q[1] &&
                                  (pf_wmask_is[15:8] & cand_mask_q[1]) == cand_mask_q[1]);
  p_head_grows:  assert property (head_act_q && st_valid_is != 2'b00 && !head_grow_q |->
                                  st_wmask_is == head_mask_q);
  p_cand0_grows: assert property (cand_act_q[0] && !cand_grow_q[0] |-> pf_wmask_is[7:0] == cand_mask_q[0]);
  p_cand1_grows: assert property (cand_act_q[1] && !cand_grow_q[1] |-> pf_wmask_is[15:8] == cand_mask_q[1]);
  p_amo_kept:    assert property (atom_phase_q |->
                                  st_dwaddr_is == st_dwaddr_q && st_kind_is == KIND_AMO &&
                                  !st_valid_is[!atom_half_q]);
  p_head_waits:  assert property (st_wait_q != 2'b00 |->
                                  (st_wait_q & ~st_valid_is) == 2'b00 &&
                                  st_dwaddr_is == st_dwaddr_q && st_kind_is == st_kind_q);
  p_head_once:   assert property ((st_valid_is & st_done_q) == 2'b00);
  p_head_halves: assert property (st_kind_is == KIND_STORE && st_valid_is != 2'b00 |->
                                  st_valid_is == ({st_wmask_is[7:4] != 4'h0, st_wmask_is[3:0] != 4'h0} &
                                                  ~st_done_q));
  p_head_single: assert property (st_kind_is != KIND_STORE |-> st_valid_is != 2'b11);
  p_cand_run:    assert property ((pf_valid_is[3:2] == 2'b00 || pf_valid_is[1:0] != 2'b00) &&
                                  (pf_valid_is[1:0] == 2'b00 ||
                                   pf_valid_is[1:0] == {pf_wmask_is[7:4] != 4'h0, pf_wmask_is[3:0] != 4'h0}) &&
                                  (pf_valid_is[3:2] == 2'b00 ||
                                   pf_valid_is[3:2] == {pf_wmask_is[15:12] != 4'h0, pf_wmask_is[11:8] != 4'h0}));

  // ---------------------------------------------------------------- committed bytes
  p_byte_kept:  assert property (stb_head_ptr == cmt_q |-> pending_q == 8'h00);
  p_byte_order: assert property ((drained & ~drain_found) == 8'h00);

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
    .pf_valid_is    (pf_valid_is),
    .pf_dwaddr_is   (pf_dwaddr_is),
    .pf_wmask_is    (pf_wmask_is),
    .cmt_ptr_q      (cmt_ptr_q),
    .valid_q        (valid_q),
    .committed_q    (committed_q)
);
