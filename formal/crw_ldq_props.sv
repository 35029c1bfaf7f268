// ============================================================================
// crw_ldq_props.sv : Proved load-queue properties for simulation
// ============================================================================

module crw_ldq_props (
    input logic        clk,
    input logic        rst_ni,
    input logic        init_busy,
    input logic [7:0]  ldq_valid,
    input logic        ldq_free_avail,
    input logic [2:0]  ldq_free_idx,
    input logic        alloc_valid_is,
    input logic [5:0]  alloc_tag_is,
    input logic [31:0] alloc_addr_is,
    input logic        alloc_two_is,
    input logic        pass_valid_is,
    input logic [2:0]  pass_idx_is,
    input logic [1:0]  pass_need_is,
    input logic [1:0]  pass_gnt_is,
    input logic        sel_retry,
    input logic        sel_ready,
    input logic [2:0]  sel_idx,
    input logic        bk_valid,
    input logic [2:0]  bk_idx,
    input logic        bk_fault,
    input logic        bk_hazard,
    input logic        wb_free_valid,
    input logic [2:0]  wb_free_idx,
    input logic        sq_valid,
    input logic [5:0]  sq_from,
    input logic [2:0]  state_q [0:7]
);

  `include "crw_chk_reset.svh"

  localparam logic [2:0] ST_READY = 3'd2;
  localparam logic [2:0] ST_RETRY = 3'd3;

  // An offered word loses at most six times in a row (C0 to C5 of the
  // worst case in the architecture), so the seventh offer is granted.
  localparam int LOST_MAX    = 6;
  localparam int READY_BOUND = 13;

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
  // Reference queue
  // ==========================================================================

  // One record per entry, kept from the calls alone: the load's tag and
  // words, the words read by an accepted bank-stage pass since its last wait,
  // and whether it has performed (final read accepted, or faulted).
  logic [7:0]  live_q;
  logic [7:0]  done_q;
  logic [7:0]  fault_q;
  logic [7:0]  two_q;
  logic [5:0]  tag_q  [0:7];
  logic [14:0] word_q [0:7];
  logic [1:0]  got_q  [0:7];

  // ---------------------------------------------------------------- last pass
  logic        pass_valid_q;
  logic [2:0]  pass_idx_q;
  logic [1:0]  pass_gnt_q;

  logic        bk_read;
  logic [7:0]  sq_hit;

  always_comb begin
    bk_read = bk_valid && !bk_hazard && !bk_fault;
    for (int e = 0; e < 8; e++) begin
      sq_hit[e] = sq_valid && live_q[e] && at_or_after(tag_q[e], sq_from);
    end
  end

  function automatic logic [1:0] words_of(input int e);
    return {two_q[e], 1'b1};
  endfunction

  function automatic logic covers(input int e, input logic [14:0] word);
    return word_q[e] == word || (two_q[e] && 15'(word_q[e] + 15'd1) == word);
  endfunction

  function automatic logic older(input int a, input int b);
    return a != b && !at_or_after(tag_q[a], tag_q[b]);
  endfunction

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= '0;
      done_q       <= '0;
      fault_q      <= '0;
      two_q        <= '0;
      pass_valid_q <= 1'b0;
      pass_idx_q   <= '0;
      pass_gnt_q   <= '0;
      for (int e = 0; e < 8; e++) begin
        tag_q[e]  <= '0;
        word_q[e] <= '0;
        got_q[e]  <= '0;
      end
    end else begin
      logic [7:0] live;
      live = live_q;

      pass_valid_q <= pass_valid_is;
      pass_idx_q   <= pass_idx_is;
      pass_gnt_q   <= pass_gnt_is;

      // bank stage
      if (bk_valid) begin
        if (bk_fault) begin
          done_q[bk_idx]  <= 1'b1;
          fault_q[bk_idx] <= 1'b1;
        end else if (bk_hazard) begin
          got_q[bk_idx] <= 2'b00;
        end else begin
          got_q[bk_idx] <= got_q[bk_idx] | pass_gnt_q;
          if ((got_q[bk_idx] | pass_gnt_q) == words_of(bk_idx)) done_q[bk_idx] <= 1'b1;
        end
      end

      // writeback and squash
      if (wb_free_valid) live[wb_free_idx] = 1'b0;
      live = live & ~sq_hit;

      // allocation
      if (alloc_valid_is) begin
        live[ldq_free_idx]    = 1'b1;
        done_q[ldq_free_idx]  <= 1'b0;
        fault_q[ldq_free_idx] <= 1'b0;
        two_q[ldq_free_idx]   <= alloc_two_is;
        tag_q[ldq_free_idx]   <= alloc_tag_is;
        word_q[ldq_free_idx]  <= alloc_addr_is[16:2];
        got_q[ldq_free_idx]   <= 2'b00;
      end
      live_q <= live;
    end
  end

  // ==========================================================================
  // Ready time of the oldest unperformed load
  // ==========================================================================

  // A count runs while the entry is ready or retained and no older load
  // waits to perform. It restarts when the bank stage sends the load back
  // to wait, even if it is woken in the same cycle, and a cycle in which the
  // slot goes to an atomic at the store-buffer head is not counted.
  logic [7:0] counted;
  logic [3:0] ready_count_q [0:7];

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      counted[e] = live_q[e] && (state_q[e] == ST_READY || state_q[e] == ST_RETRY);
      for (int j = 0; j < 8; j++) begin
        if (live_q[j] && !done_q[j] && older(j, e)) counted[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < 8; e++) ready_count_q[e] <= '0;
    end else begin
      for (int e = 0; e < 8; e++) begin
        if (!counted[e] || (bk_hazard && bk_idx == 3'(e))) begin
          ready_count_q[e] <= '0;
        end else if ((sel_retry || pass_valid_is) && !init_busy) begin
          ready_count_q[e] <= ready_count_q[e] + 4'(ready_count_q[e] != 4'hf);
        end
      end
    end
  end

  // ---------------------------------------------------------------- lost offers of each word
  logic [2:0] lost_q     [0:1];
  logic [2:0] lost_idx_q [0:1];
  logic [1:0] lost_run;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      lost_run[w] = sel_retry && lost_q[w] != 3'd0 && lost_idx_q[w] == sel_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q     <= '{default: '0};
      lost_idx_q <= '{default: '0};
    end else begin
      for (int w = 0; w < 2; w++) begin
        if (init_busy) begin
          lost_q[w] <= lost_q[w];
        end else if (!(pass_valid_is && pass_need_is[w]) || pass_gnt_is[w]) begin
          lost_q[w] <= 3'd0;
        end else begin
          lost_q[w] <= (lost_run[w] ? lost_q[w] : 3'd0) + 3'd1;
        end
        lost_idx_q[w] <= pass_idx_is;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [14:0] bk_word;
  logic [7:0]  order_read_ok;
  logic [7:0]  order_free_ok;
  logic [7:0]  bound_ok;
  logic [7:0]  oldest_ok;

  always_comb begin
    bk_word = word_q[bk_idx];
    for (int j = 0; j < 8; j++) begin
      order_read_ok[j] = !(bk_read && live_q[j] && !done_q[j] && older(j, bk_idx) &&
                           ((pass_gnt_q[0] && covers(j, bk_word)) ||
                            (pass_gnt_q[1] && covers(j, 15'(bk_word + 15'd1)))));
      order_free_ok[j] = !(wb_free_valid && !fault_q[wb_free_idx] && live_q[j] &&
                           older(j, wb_free_idx) &&
                           (covers(j, word_q[wb_free_idx]) ||
                            (two_q[wb_free_idx] && covers(j, 15'(word_q[wb_free_idx] + 15'd1)))));
      bound_ok[j]      = !counted[j] || ready_count_q[j] < 4'(READY_BOUND);
      oldest_ok[j]     = !(state_q[j] == ST_READY && older(j, sel_idx));
    end
  end

  // ---------------------------------------------------------------- same-word order
  p_order_read:  assert property (order_read_ok == 8'hff);
  p_order_free:  assert property (order_free_ok == 8'hff);

  // ---------------------------------------------------------------- allocation and free
  p_alloc_free:  assert property (alloc_valid_is |-> ldq_free_avail && !live_q[ldq_free_idx]);
  p_free_once:   assert property (wb_free_valid |-> live_q[wb_free_idx] && done_q[wb_free_idx]);
  p_occupancy:   assert property (ldq_valid == live_q && ldq_free_avail == (live_q != 8'hff));

  // ---------------------------------------------------------------- ready loads reach the bank
  p_oldest:      assert property (sel_ready && !sel_retry |->
                                  state_q[sel_idx] == ST_READY && oldest_ok == 8'hff);
  p_ready_bound: assert property (bound_ok == 8'hff);

  // ---------------------------------------------------------------- environment of the proof
  p_bank_pass:   assert property (bk_valid |->
                                  pass_valid_q && pass_idx_q == bk_idx && pass_gnt_q != 2'b00);
  p_fair_grant0: assert property (!init_busy && pass_valid_is && pass_need_is[0] && lost_run[0] &&
                                  lost_q[0] >= 3'(LOST_MAX) |-> pass_gnt_is[0]);
  p_fair_grant1: assert property (!init_busy && pass_valid_is && pass_need_is[1] && lost_run[1] &&
                                  lost_q[1] >= 3'(LOST_MAX) |-> pass_gnt_is[1]);

endmodule

// The grant bounds do not count the cycles of an initialization, in which the
// crossbar grants nothing.
bind crw_ldq crw_ldq_props u_ldq_props (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .init_busy     (crw_top.init_busy),
    .ldq_valid     (ldq_valid),
    .ldq_free_avail(ldq_free_avail),
    .ldq_free_idx  (ldq_free_idx),
    .alloc_valid_is(alloc_valid_is),
    .alloc_tag_is  (alloc_tag_is),
    .alloc_addr_is (alloc_addr_is),
    .alloc_two_is  (alloc_two_is),
    .pass_valid_is (pass_valid_is),
    .pass_idx_is   (pass_idx_is),
    .pass_need_is  (pass_need_is),
    .pass_gnt_is   (pass_gnt_is),
    .sel_retry     (sel_retry),
    .sel_ready     (sel_ready),
    .sel_idx       (sel_idx),
    .bk_valid      (bk_valid),
    .bk_idx        (bk_idx),
    .bk_fault      (bk_fault),
    .bk_hazard     (bk_hazard),
    .wb_free_valid (wb_free_valid),
    .wb_free_idx   (wb_free_idx),
    .sq_valid      (sq_valid),
    .sq_from       (sq_from),
    .state_q       (state_q)
);
