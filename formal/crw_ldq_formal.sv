// ============================================================================
// crw_ldq_formal.sv : Proof harness for the load queue
// ============================================================================

module crw_ldq_formal (
    input logic        clk,
    input logic        req_valid,
    input logic [14:0] req_waddr,
    input logic        req_two,
    input logic        tag_skip,
    input logic        atom_req,
    input logic [1:0]  ld_gnt,
    input logic        bk_fault,
    input logic        bk_fwd_wait,
    input logic [2:0]  bk_fwd_wait_idx,
    input logic [7:0]  stb_event,
    input logic [7:0]  bar_block,
    input logic        sq_valid,
    input logic [5:0]  sq_from
);

  localparam logic [2:0] ST_FREE   = 3'd0;
  localparam logic [2:0] ST_WAIT   = 3'd1;
  localparam logic [2:0] ST_READY  = 3'd2;
  localparam logic [2:0] ST_RETRY  = 3'd3;
  localparam logic [2:0] ST_FLIGHT = 3'd4;

  // An offered word loses at most six times in a row (C0 to C5 of the
  // worst case in the architecture), so the seventh offer is granted.
  localparam int LOST_MAX    = 6;
  localparam int READY_BOUND = 13;

  // ---------------------------------------------------------------- reset
  // Reset is asserted in the first cycle only.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_ni = started;

  function automatic logic at_or_after(input logic [5:0] tag, input logic [5:0] from);
    logic [5:0] distance;
    distance = tag - from;
    return !distance[5];
  endfunction

  // ---------------------------------------------------------------- design
  logic [7:0]  ldq_valid;
  logic        ldq_free_avail;
  logic [2:0]  ldq_free_idx;
  logic        sel_retry;
  logic        sel_ready;
  logic [2:0]  sel_idx;
  logic [5:0]  sel_tag;
  logic [1:0]  sel_need;
  logic        bk_hazard;

  logic        alloc_valid_is;
  logic        pass_valid_is;
  logic [2:0]  pass_idx_is;
  logic [1:0]  pass_need_is;
  logic [1:0]  pass_gnt_is;
  logic        bk_valid_q;
  logic [2:0]  bk_idx_q;
  logic [1:0]  bk_gnt_q;
  logic        bk_final_q;
  logic [5:0]  bk_tag_q;
  logic        wb_free_q;
  logic [2:0]  wb_idx_q;
  logic [5:0]  next_tag_q;

  crw_ldq dut (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .ldq_valid        (ldq_valid),
      .ldq_free_avail   (ldq_free_avail),
      .ldq_free_idx     (ldq_free_idx),
      .alloc_valid_is   (alloc_valid_is),
      .alloc_tag_is     (next_tag_q),
      .alloc_addr_is    ({15'd0, req_waddr, 2'd0}),
      .alloc_priv_is    (1'b0),
      .alloc_size_is    (2'd2),
      .alloc_unsigned_is(1'b0),
      .alloc_two_is     (req_two),
      .alloc_tail_is    (4'd0),
      .pass_valid_is    (pass_valid_is),
      .pass_idx_is      (pass_idx_is),
      .pass_need_is     (pass_need_is),
      .pass_gnt_is      (pass_gnt_is),
      .sel_retry        (sel_retry),
      .sel_ready        (sel_ready),
      .sel_idx          (sel_idx),
      .sel_tag          (sel_tag),
      .sel_addr         (),
      .sel_priv         (),
      .sel_size         (),
      .sel_unsigned     (),
      .sel_two          (),
      .sel_need         (sel_need),
      .sel_tail         (),
      .bk_valid         (bk_valid_q),
      .bk_idx           (bk_idx_q),
      .bk_final         (bk_final_q),
      .bk_fault         (bk_fault),
      .bk_fwd_wait      (bk_fwd_wait),
      .bk_fwd_wait_idx  (bk_fwd_wait_idx),
      .bk_hazard        (bk_hazard),
      .wb_free_valid    (wb_free_q),
      .wb_free_idx      (wb_idx_q),
      .keep_we          (2'b00),
      .keep_wdata       (64'h0),
      .keep_ue_wdata    (2'b00),
      .keep_data        (),
      .keep_ue          (),
      .stb_event        (stb_event),
      .bar_block        (bar_block),
      .sq_valid         (sq_valid),
      .sq_from          (sq_from)
  );

  // ==========================================================================
  // Issue slot, bank and writeback stages
  // ==========================================================================

  // The slot follows the issue rules of the hart pipeline: a retained load,
  // then an atomic at the store-buffer head, then the oldest woken load, then
  // a new load request.
  logic       slot_new;
  logic       pass_old;
  logic       pass_new;
  logic       pass_load;
  logic [5:0] is_tag;
  logic       is_squashed;
  logic       pass_final;
  logic       pass_cut;
  logic       load_go;
  logic       bk_squashed;
  logic       bk_go;

  always_comb begin
    slot_new       = !sel_retry && !atom_req && !sel_ready;
    pass_old       = sel_retry || (!atom_req && sel_ready);
    pass_new       = req_valid && slot_new && ldq_free_avail;
    pass_load      = pass_old || pass_new;
    is_tag         = pass_old ? sel_tag : next_tag_q;
    is_squashed    = sq_valid && at_or_after(is_tag, sq_from);
    pass_idx_is    = pass_old ? sel_idx : ldq_free_idx;
    pass_need_is   = pass_old ? sel_need : {req_two, 1'b1};
    pass_gnt_is    = pass_load ? ld_gnt & pass_need_is : 2'b00;
    pass_final     = (pass_need_is & ~pass_gnt_is) == 2'b00;
    pass_cut       = pass_old && bk_valid_q && (bk_fault || bk_hazard) && bk_idx_q == sel_idx;
    load_go        = pass_load && pass_gnt_is != 2'b00 && !pass_cut && !is_squashed;
    alloc_valid_is = pass_new && !is_squashed;
    pass_valid_is  = pass_load && !is_squashed;
    bk_squashed    = sq_valid && at_or_after(bk_tag_q, sq_from);
    bk_go          = bk_valid_q && !bk_squashed && !bk_hazard;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      bk_valid_q <= 1'b0;
      bk_idx_q   <= '0;
      bk_gnt_q   <= '0;
      bk_final_q <= 1'b0;
      bk_tag_q   <= '0;
      wb_free_q  <= 1'b0;
      wb_idx_q   <= '0;
      next_tag_q <= '0;
    end else begin
      bk_valid_q <= load_go;
      if (load_go) begin
        bk_idx_q   <= pass_idx_is;
        bk_gnt_q   <= pass_gnt_is;
        bk_final_q <= pass_final;
        bk_tag_q   <= is_tag;
      end
      wb_free_q <= bk_go && (bk_fault || bk_final_q);
      wb_idx_q  <= bk_idx_q;

      // tags in program order, restarting at the squash point
      if (sq_valid) begin
        next_tag_q <= sq_from;
      end else begin
        next_tag_q <= next_tag_q + 6'(pass_new) + 6'(tag_skip);
      end
    end
  end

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

  logic        bk_read;
  logic [7:0]  sq_hit;

  always_comb begin
    bk_read = bk_valid_q && !bk_hazard && !bk_fault;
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

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      live_q  <= '0;
      done_q  <= '0;
      fault_q <= '0;
      two_q   <= '0;
      for (int e = 0; e < 8; e++) begin
        tag_q[e]  <= '0;
        word_q[e] <= '0;
        got_q[e]  <= '0;
      end
    end else begin
      logic [7:0] live;
      live = live_q;

      // bank stage
      if (bk_valid_q) begin
        if (bk_fault) begin
          done_q[bk_idx_q]  <= 1'b1;
          fault_q[bk_idx_q] <= 1'b1;
        end else if (bk_hazard) begin
          got_q[bk_idx_q] <= 2'b00;
        end else begin
          got_q[bk_idx_q] <= got_q[bk_idx_q] | bk_gnt_q;
          if ((got_q[bk_idx_q] | bk_gnt_q) == words_of(bk_idx_q)) done_q[bk_idx_q] <= 1'b1;
        end
      end

      // writeback and squash
      if (wb_free_q) live[wb_idx_q] = 1'b0;
      live = live & ~sq_hit;

      // allocation
      if (alloc_valid_is) begin
        live[ldq_free_idx]    = 1'b1;
        done_q[ldq_free_idx]  <= 1'b0;
        fault_q[ldq_free_idx] <= 1'b0;
        two_q[ldq_free_idx]   <= req_two;
        tag_q[ldq_free_idx]   <= next_tag_q;
        word_q[ldq_free_idx]  <= req_waddr;
        got_q[ldq_free_idx]   <= 2'b00;
      end
      live_q <= live;
    end
  end

  // ==========================================================================
  // Hart and crossbar behaviour assumed
  // ==========================================================================

  logic [6:0] oldest_gap;

  always_comb begin
    oldest_gap = '0;
    for (int e = 0; e < 8; e++) begin
      if (live_q[e] && 7'(6'(next_tag_q - tag_q[e])) > oldest_gap) begin
        oldest_gap = 7'(6'(next_tag_q - tag_q[e]));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // one request a cycle takes the next tag, inside the window of 32
      assume (!(pass_new && tag_skip));
      if (pass_new || tag_skip) assume (oldest_gap <= 7'd31);
      if (sq_valid) assume (6'(next_tag_q - sq_from) <= 6'd31);
    end
  end

  // ==========================================================================
  // Queue properties
  // ==========================================================================

  // The ready task takes these as given, because the order task proves them
  // under fewer assumptions, and its own induction then stays small.
`ifdef CRW_FORMAL_READY
  `define CRW_QUEUE_CHECK assume
`else
  `define CRW_QUEUE_CHECK assert
`endif

  logic [14:0] bk_word;
  logic [7:0]  order_read_ok;
  logic [7:0]  order_free_ok;

  always_comb begin
    bk_word = word_q[bk_idx_q];
    for (int j = 0; j < 8; j++) begin
      order_read_ok[j] = !(bk_read && live_q[j] && !done_q[j] && older(j, bk_idx_q) &&
                           ((bk_gnt_q[0] && covers(j, bk_word)) ||
                            (bk_gnt_q[1] && covers(j, 15'(bk_word + 15'd1)))));
      order_free_ok[j] = !(wb_free_q && !fault_q[wb_idx_q] && live_q[j] && older(j, wb_idx_q) &&
                           (covers(j, word_q[wb_idx_q]) ||
                            (two_q[wb_idx_q] && covers(j, 15'(word_q[wb_idx_q] + 15'd1)))));
    end
  end

  always_comb begin
    if (rst_ni) begin
      // ---------------------------------------------------------------- same-word order
      a_order_read: `CRW_QUEUE_CHECK (order_read_ok == 8'hff);
      a_order_free: `CRW_QUEUE_CHECK (order_free_ok == 8'hff);

      // ---------------------------------------------------------------- allocation and free
      a_alloc_free: `CRW_QUEUE_CHECK (!alloc_valid_is ||
                                      (ldq_free_avail && !live_q[ldq_free_idx]));
      a_free_once:  `CRW_QUEUE_CHECK (!wb_free_q || (live_q[wb_idx_q] && done_q[wb_idx_q]));
      a_occupancy:  `CRW_QUEUE_CHECK (ldq_valid == live_q && ldq_free_avail == (live_q != 8'hff));
    end
  end

  // ---------------------------------------------------------------- induction helpers
  // Every entry matches its record: fields, age order by tag, and a state
  // that agrees with the words read and with the stage registers.
  logic [1:0] pending [0:7];
  logic [7:0] age_ok  [0:7];
  logic [7:0] retry_vec;

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      pending[e]   = (bk_valid_q && bk_idx_q == 3'(e)) ? bk_gnt_q : 2'b00;
      retry_vec[e] = dut.state_q[e] == ST_RETRY;
      for (int j = 0; j < 8; j++) begin
        age_ok[e][j] = j == e ? !dut.age_q[e][e] : !live_q[e] || !live_q[j] ||
                       (tag_q[e] != tag_q[j] && dut.age_q[e][j] == older(e, j));
      end
    end
  end

  for (genvar e = 0; e < 8; e++) begin : g_entry
    always_comb begin
      if (rst_ni) begin
        h_state:   `CRW_QUEUE_CHECK (dut.state_q[e] <= ST_FLIGHT);
        h_fields:  `CRW_QUEUE_CHECK (!live_q[e] ||
                                     (dut.tag_q[e] == tag_q[e] &&
                                      dut.addr_q[e][16:2] == word_q[e] &&
                                      dut.two_q[e] == two_q[e] &&
                                      6'(next_tag_q - tag_q[e]) != 6'd0 &&
                                      6'(next_tag_q - tag_q[e]) <= 6'd32));
        h_waiting: `CRW_QUEUE_CHECK (!(dut.state_q[e] == ST_WAIT || dut.state_q[e] == ST_READY) ||
                                     (got_q[e] == 2'b00 && !done_q[e] &&
                                      dut.need_q[e] == words_of(e)));
        h_retry:   `CRW_QUEUE_CHECK (dut.state_q[e] != ST_RETRY ||
                                     (!done_q[e] && dut.need_q[e] != 2'b00 &&
                                      dut.need_q[e] == (words_of(e) & ~(got_q[e] | pending[e]))));
        h_flight:  `CRW_QUEUE_CHECK (dut.state_q[e] != ST_FLIGHT || done_q[e] ||
                                     (bk_valid_q && bk_idx_q == 3'(e) && bk_final_q));
        h_done:    `CRW_QUEUE_CHECK (!done_q[e] || !live_q[e] ||
                                     (dut.state_q[e] == ST_FLIGHT && wb_free_q &&
                                      wb_idx_q == 3'(e)));
        h_got:     `CRW_QUEUE_CHECK (!live_q[e] || done_q[e] ||
                                     ((got_q[e] & ~words_of(e)) == 2'b00 &&
                                      got_q[e] != words_of(e)));
        h_fault:   `CRW_QUEUE_CHECK (!fault_q[e] || done_q[e]);
        h_age:     `CRW_QUEUE_CHECK (age_ok[e] == 8'hff);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_one_retry: `CRW_QUEUE_CHECK ((retry_vec & (retry_vec - 8'd1)) == 8'h00);
      h_bank:      `CRW_QUEUE_CHECK (!bk_valid_q ||
                                     (live_q[bk_idx_q] && !done_q[bk_idx_q] && bk_gnt_q != 2'b00 &&
                                      bk_tag_q == tag_q[bk_idx_q] &&
                                      (bk_gnt_q & (got_q[bk_idx_q] | ~words_of(bk_idx_q))) == 2'b00 &&
                                      bk_final_q == ((got_q[bk_idx_q] | bk_gnt_q) ==
                                                     words_of(bk_idx_q)) &&
                                      dut.state_q[bk_idx_q] == (bk_final_q ? ST_FLIGHT : ST_RETRY)));
    end
  end

`ifdef CRW_FORMAL_READY
  // ==========================================================================
  // Ready loads reach the bank
  // ==========================================================================

  // ---------------------------------------------------------------- fair grants
  // A run of lost offers belongs to one retained load and restarts with any
  // other pass.
  logic [2:0] lost_q     [0:1];
  logic [2:0] lost_idx_q [0:1];
  logic [1:0] lost_run;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      lost_run[w] = sel_retry && lost_q[w] != 3'd0 && lost_idx_q[w] == sel_idx;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < 2; w++) begin
      if (!rst_ni || !(pass_load && pass_need_is[w]) || pass_gnt_is[w]) begin
        lost_q[w] <= 3'd0;
      end else begin
        lost_q[w] <= (lost_run[w] ? lost_q[w] : 3'd0) + 3'd1;
      end
      lost_idx_q[w] <= pass_idx_is;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int w = 0; w < 2; w++) begin
        if (pass_load && pass_need_is[w] && lost_run[w] && lost_q[w] >= 3'(LOST_MAX)) begin
          assume (ld_gnt[w]);
        end
      end
    end
  end

  // ---------------------------------------------------------------- ready time
  // A count runs while the entry is ready or retained and no older load
  // waits to perform. It restarts when the bank stage sends the load back
  // to wait, even if it is woken in the same cycle, and a cycle in which the
  // slot goes to an atomic at the store-buffer head is not counted.
  logic [7:0] counted;
  logic [3:0] ready_count_q [0:7];

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      counted[e] = live_q[e] && (dut.state_q[e] == ST_READY || dut.state_q[e] == ST_RETRY);
      for (int j = 0; j < 8; j++) begin
        if (live_q[j] && !done_q[j] && older(j, e)) counted[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < 8; e++) begin
      if (!rst_ni || !counted[e] || (bk_hazard && bk_idx_q == 3'(e))) begin
        ready_count_q[e] <= '0;
      end else if (sel_retry || pass_valid_is) begin
        ready_count_q[e] <= ready_count_q[e] + 4'(ready_count_q[e] != 4'hf);
      end
    end
  end

  // ---------------------------------------------------------------- properties
  logic [7:0] bound_ok;
  logic [7:0] oldest_ok;

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      bound_ok[j]  = !counted[j] || ready_count_q[j] < 4'(READY_BOUND);
      oldest_ok[j] = !(dut.state_q[j] == ST_READY && older(j, sel_idx));
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_oldest:      assert (!sel_ready || sel_retry ||
                             (dut.state_q[sel_idx] == ST_READY && oldest_ok == 8'hff));
      a_ready_bound: assert (bound_ok == 8'hff);
    end
  end

  // ---------------------------------------------------------------- induction helper
  // A retained load has lost each word it still needs in every offer since
  // its count began, or since its first offer in this ready spell, which
  // came after at most six counted cycles behind another retained load.
  logic [7:0] lost_ok;

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      lost_ok[e] = 1'b1;
      for (int w = 0; w < 2; w++) begin
        if (dut.state_q[e] == ST_RETRY && dut.need_q[e][w] &&
            (lost_idx_q[w] != 3'(e) || lost_q[w] == 3'd0 ||
             (counted[e] && 5'(ready_count_q[e]) > 5'(lost_q[w]) + 5'(LOST_MAX)))) begin
          lost_ok[e] = 1'b0;
        end
        for (int r = 0; r < 8; r++) begin
          if (counted[e] && dut.state_q[e] == ST_READY && dut.state_q[r] == ST_RETRY &&
              dut.need_q[r][w] && 5'(ready_count_q[e]) >= 5'(lost_q[w])) begin
            lost_ok[e] = 1'b0;
          end
        end
      end
      if (counted[e] && dut.state_q[e] == ST_READY && ready_count_q[e] > 4'(LOST_MAX)) begin
        lost_ok[e] = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_lost: assert (lost_ok == 8'hff && lost_q[0] <= 3'(LOST_MAX) && lost_q[1] <= 3'(LOST_MAX));
    end
  end
`endif

endmodule
