// ============================================================================
// crw_stb_formal.sv : Proof harness for the store buffer
// ============================================================================

module crw_stb_formal #(
    parameter int DEPTH = 8
) (
    input logic        clk,
    input logic        alloc_valid_is,
    input logic        alloc_two_is,
    input logic [5:0]  alloc_tag_is,
    input logic [1:0]  alloc_kind_is,
    input logic [3:0]  alloc_func_is,
    input logic [13:0] alloc_dwaddr_is,
    input logic [7:0]  alloc_mask0_is,
    input logic [7:0]  alloc_mask1_is,
    input logic [1:0]  alloc_off_is,
    input logic        tag_skip,
    input logic        sd_valid,
    input logic [5:0]  sd_tag,
    input logic [31:0] sd_data,
    input logic        kill_valid_bk,
    input logic        cmt_valid,
    input logic [5:0]  cmt_tag,
    input logic        sq_valid,
    input logic [5:0]  sq_from,
    input logic        atom_slot_is,
    input logic [1:0]  st_gnt_is,
    input logic        st_held_is,
    input logic [13:0] watch_dwaddr0,
    input logic [2:0]  watch_byte0,
    input logic [13:0] watch_dwaddr1,
    input logic [2:0]  watch_byte1
);

  localparam int IDX_W = $clog2(DEPTH);
  localparam int PTR_W = IDX_W + 1;

  localparam logic [1:0] KIND_STORE = 2'd0;
  localparam logic [1:0] KIND_LR    = 2'd1;

  // ---------------------------------------------------------------- reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_ni = started;

  // ---------------------------------------------------------------- kill follows allocation by one cycle
  logic             alloc_valid_q;
  logic [IDX_W-1:0] alloc_idx_q;
  logic             alloc_two_q;

  // ---------------------------------------------------------------- design
  logic [IDX_W-1:0] alloc_idx_is;
  logic [PTR_W-1:0] stb_head_ptr;
  logic [PTR_W-1:0] stb_tail_ptr;
  logic [1:0]  stb_room;
  logic        stb_empty;
  logic        atom_req;
  logic [1:0]  st_valid_is;
  logic [13:0] st_dwaddr_is;
  logic [63:0] st_wdata_is;
  logic [7:0]  st_wmask_is;
  logic [1:0]  st_kind_is;
  logic        st_full;
  logic [3:0]  pf_valid_is;
  logic [27:0] pf_dwaddr_is;
  logic [15:0] pf_wmask_is;

  crw_stb #(
      .DEPTH(DEPTH)
  ) dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .alloc_valid_is (alloc_valid_is),
      .alloc_two_is   (alloc_two_is),
      .alloc_tag_is   (alloc_tag_is),
      .alloc_kind_is  (alloc_kind_is),
      .alloc_func_is  (alloc_func_is),
      .alloc_aq_is    (1'b0),
      .alloc_rl_is    (1'b0),
      .alloc_dwaddr_is(alloc_dwaddr_is),
      .alloc_mask0_is (alloc_mask0_is),
      .alloc_mask1_is (alloc_mask1_is),
      .alloc_off_is   (alloc_off_is),
      .alloc_idx_is   (alloc_idx_is),
      .stb_head_ptr   (stb_head_ptr),
      .stb_tail_ptr   (stb_tail_ptr),
      .stb_room       (stb_room),
      .stb_empty      (stb_empty),
      .stb_event      (),
      .sd_valid       (sd_valid),
      .sd_tag         (sd_tag),
      .sd_data        (sd_data),
      .kill_valid_bk  (kill_valid_bk),
      .kill_idx_bk    (alloc_idx_q),
      .kill_two_bk    (alloc_two_q),
      .cmt_valid      (cmt_valid),
      .cmt_tag        (cmt_tag),
      .sq_valid       (sq_valid),
      .sq_from        (sq_from),
      .fwd_valid_bk   (1'b0),
      .fwd_waddr_bk   (30'h0),
      .fwd_bmask_bk   (8'h00),
      .fwd_tail_bk    ('0),
      .fwd_hit_bk     (),
      .fwd_data_bk    (),
      .fwd_wait_bk    (),
      .fwd_wait_idx_bk(),
      .atom_req       (atom_req),
      .atom_tag       (),
      .atom_kind      (),
      .atom_slot_is   (atom_slot_is),
      .st_valid_is    (st_valid_is),
      .st_dwaddr_is   (st_dwaddr_is),
      .st_wdata_is    (st_wdata_is),
      .st_wmask_is    (st_wmask_is),
      .st_kind_is     (st_kind_is),
      .st_func_is     (),
      .st_full        (st_full),
      .st_gnt_is      (st_gnt_is),
      .st_held_is     (st_held_is),
      .pf_valid_is    (pf_valid_is),
      .pf_dwaddr_is   (pf_dwaddr_is),
      .pf_wmask_is    (pf_wmask_is)
  );

  function automatic logic at_or_after(input logic [5:0] tag, input logic [5:0] from);
    logic [5:0] distance;
    distance = tag - from;
    return !distance[5];
  endfunction

  // ==========================================================================
  // Reference buffer
  // ==========================================================================

  // One record per slot, kept from the hart's calls alone. A committed record
  // stays until its slot is allocated again. The head pointer of the design
  // says which committed slots have left, and is checked against the commit
  // pointer kept here.
  logic [PTR_W-1:0] tail_q;
  logic [PTR_W-1:0] cmt_q;
  logic [5:0]       next_tag_q;

  logic [DEPTH-1:0] slot_valid_q;
  logic [DEPTH-1:0] slot_cmt_q;
  logic [DEPTH-1:0] slot_dead_q;
  logic [DEPTH-1:0] slot_dv_q;
  logic [DEPTH-1:0] slot_store_q;
  logic [DEPTH-1:0] slot_aged_q;
  logic [DEPTH-1:0] slot_watch_q;
  logic [DEPTH-1:0] slot_which_q;
  logic [5:0]       slot_tag_q   [0:DEPTH-1];
  logic [1:0]       slot_off_q   [0:DEPTH-1];
  logic [7:0]       slot_byte_q  [0:DEPTH-1];
  logic [7:0]       slot_stamp_q [0:DEPTH-1];
  logic [7:0]       stamp_q;
  logic [1:0] alloc_hit0;
  logic [1:0] alloc_hit1;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      logic [13:0] dwaddr;
      logic [7:0]  mask;
      dwaddr        = alloc_dwaddr_is + 14'(e);
      mask          = e ? alloc_mask1_is : alloc_mask0_is;
      alloc_hit0[e] = (e == 0 || alloc_two_is) && dwaddr == watch_dwaddr0 && mask[watch_byte0];
      alloc_hit1[e] = (e == 0 || alloc_two_is) && dwaddr == watch_dwaddr1 && mask[watch_byte1];
    end
  end

  // ---------------------------------------------------------------- committed bytes awaiting the lane
  logic [PTR_W-1:0] queue_count_q;
  logic [DEPTH-1:0] queue_which_q;
  logic [7:0]       queue_byte_q [0:DEPTH-1];

  // ---------------------------------------------------------------- watched byte of a value
  function automatic logic [7:0] value_byte(input logic [31:0] value, input logic [1:0] off,
                                            input logic [2:0] position);
    logic [1:0] lane;
    lane = position[1:0] - off;
    return value[lane*8+:8];
  endfunction

  logic [IDX_W-1:0] cmt_idx;
  logic [IDX_W-1:0] cmt_next;
  logic             cmt_first;
  logic             cmt_second;
  logic [DEPTH-1:0] killing;
  logic [PTR_W-1:0] used;
  logic [DEPTH-1:0] waiting;

  always_comb begin
    cmt_idx  = cmt_q[IDX_W-1:0];
    cmt_next = cmt_idx + IDX_W'(1);
    killing  = '0;
    if (kill_valid_bk) begin
      killing[alloc_idx_q] = 1'b1;
      if (alloc_two_q) killing[alloc_idx_q+IDX_W'(1)] = 1'b1;
    end
    cmt_first  = cmt_valid && cmt_q != tail_q && slot_valid_q[cmt_idx] && !slot_cmt_q[cmt_idx] &&
                 !slot_dead_q[cmt_idx] && !killing[cmt_idx] && slot_tag_q[cmt_idx] == cmt_tag;
    cmt_second = cmt_first && PTR_W'(cmt_q + 1) != tail_q && slot_valid_q[cmt_next] &&
                 !slot_cmt_q[cmt_next] && slot_tag_q[cmt_next] == cmt_tag;
    used       = tail_q - stb_head_ptr;
    waiting    = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (PTR_W'(k) < PTR_W'(cmt_q - stb_head_ptr)) waiting[stb_head_ptr[IDX_W-1:0]+IDX_W'(k)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------- lane observations
  logic [1:0] seen;
  logic [7:0] seen_byte [0:1];
  logic [1:0] seen_ok;
  logic [PTR_W-1:0] seen_pop [0:1];

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      logic [13:0] watch_dwaddr;
      logic [2:0]  watch_byte;
      logic        found;
      logic        blocked;
      watch_dwaddr = j ? watch_dwaddr1 : watch_dwaddr0;
      watch_byte   = j ? watch_byte1 : watch_byte0;
      seen[j]      = st_kind_is == KIND_STORE && st_dwaddr_is == watch_dwaddr &&
                     st_wmask_is[watch_byte] && st_valid_is[watch_byte[2]] &&
                     st_gnt_is[watch_byte[2]];
      seen_byte[j] = st_wdata_is[watch_byte*8+:8];

      // The value drained must be the oldest queued value of this byte, or a
      // younger one when the older ones were merged away. No other byte may
      // be passed over.
      found       = 1'b0;
      blocked     = 1'b0;
      seen_pop[j] = '0;
      for (int m = 0; m < DEPTH; m++) begin
        if (PTR_W'(m) < queue_count_q && !found && !blocked) begin
          if (queue_which_q[m] != 1'(j)) begin
            blocked = 1'b1;
          end else if (queue_byte_q[m] == seen_byte[j]) begin
            found       = 1'b1;
            seen_pop[j] = PTR_W'(m + 1);
          end
        end
      end
      seen_ok[j] = found;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_idx_q   <= '0;
      alloc_two_q   <= 1'b0;
      tail_q        <= '0;
      cmt_q         <= '0;
      next_tag_q    <= '0;
      stamp_q       <= '0;
      slot_valid_q  <= '0;
      slot_cmt_q    <= '0;
      slot_dead_q   <= '0;
      slot_dv_q     <= '0;
      slot_store_q  <= '0;
      slot_aged_q   <= '0;
      slot_watch_q  <= '0;
      slot_which_q  <= '0;
      queue_count_q <= '0;
      queue_which_q <= '0;
    end else begin
      logic [DEPTH-1:0] valid;
      logic [DEPTH-1:0] cmt;
      logic [DEPTH-1:0] dead;
      logic [DEPTH-1:0] dv;
      logic [PTR_W-1:0] squashed;
      logic             alloc_squashed;
      logic             survivor;
      logic [7:0]       survivor_stamp;
      logic [PTR_W-1:0] count;
      logic [DEPTH-1:0] which;
      logic [7:0]       bytes [0:DEPTH-1];

      alloc_valid_q <= alloc_valid_is;
      alloc_idx_q   <= alloc_idx_is;
      alloc_two_q   <= alloc_two_is;

      valid = slot_valid_q;
      cmt   = slot_cmt_q;
      dead  = slot_dead_q | (killing & slot_valid_q & ~slot_cmt_q);
      dv    = slot_dv_q;

      // store data
      for (int i = 0; i < DEPTH; i++) begin
        if (sd_valid && slot_valid_q[i] && !slot_cmt_q[i] && !slot_dv_q[i] &&
            slot_tag_q[i] == sd_tag) begin
          dv[i] = 1'b1;
          slot_byte_q[i] <= value_byte(sd_data, slot_off_q[i],
                                       slot_which_q[i] ? watch_byte1 : watch_byte0);
        end
      end

      // commit, with the committed watched bytes queued in program order
      count = queue_count_q;
      which = queue_which_q;
      for (int m = 0; m < DEPTH; m++) bytes[m] = queue_byte_q[m];
      if (cmt_first) begin
        cmt[cmt_idx] = 1'b1;
        if (slot_store_q[cmt_idx] && slot_watch_q[cmt_idx]) begin
          which[IDX_W'(count)] = slot_which_q[cmt_idx];
          bytes[IDX_W'(count)] = slot_byte_q[cmt_idx];
          count                = count + PTR_W'(1);
        end
      end
      if (cmt_second) begin
        cmt[cmt_next] = 1'b1;
        if (slot_store_q[cmt_next] && slot_watch_q[cmt_next]) begin
          which[IDX_W'(count)] = slot_which_q[cmt_next];
          bytes[IDX_W'(count)] = slot_byte_q[cmt_next];
          count                = count + PTR_W'(1);
        end
      end
      cmt_q <= cmt_q + PTR_W'(cmt_first) + PTR_W'(cmt_second);

      // drained bytes leave the queue
      for (int j = 0; j < 2; j++) begin
        if (seen[j] && seen_ok[j]) begin
          for (int m = 0; m < DEPTH; m++) begin
            if (m + seen_pop[j] < DEPTH) begin
              which[m] = which[m+seen_pop[j]];
              bytes[m] = bytes[m+seen_pop[j]];
            end
          end
          count = count - seen_pop[j];
        end
      end
      queue_count_q <= count;
      queue_which_q <= which;
      for (int m = 0; m < DEPTH; m++) queue_byte_q[m] <= bytes[m];

      // squash of the uncommitted young end
      squashed = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (sq_valid && valid[i] && !cmt[i] && at_or_after(slot_tag_q[i], sq_from)) begin
          valid[i] = 1'b0;
          squashed = squashed + PTR_W'(1);
        end
      end
      alloc_squashed = sq_valid && at_or_after(alloc_tag_is, sq_from);

      // Stamps restart after the youngest slot left by a squash, so that they
      // stay one apart per store and cannot wrap while the head waits.
      survivor       = 1'b0;
      survivor_stamp = stamp_q;
      for (int k = 0; k < DEPTH; k++) begin
        logic [IDX_W-1:0] idx;
        idx = stb_head_ptr[IDX_W-1:0] + IDX_W'(k);
        if (PTR_W'(k) < PTR_W'(tail_q - stb_head_ptr) && (valid[idx] || cmt[idx])) begin
          survivor       = 1'b1;
          survivor_stamp = slot_stamp_q[idx];
        end
      end

      // allocation
      if (alloc_valid_is) begin
        for (int e = 0; e < 2; e++) begin
          if (e == 0 || alloc_two_is) begin
            logic [IDX_W-1:0] idx;
            logic [13:0] dwaddr;
            logic [7:0]  mask;
            logic        hit0;
            logic        hit1;
            idx    = alloc_idx_is + IDX_W'(e);
            dwaddr = alloc_dwaddr_is + 14'(e);
            mask   = e ? alloc_mask1_is : alloc_mask0_is;
            hit0   = dwaddr == watch_dwaddr0 && mask[watch_byte0];
            hit1   = dwaddr == watch_dwaddr1 && mask[watch_byte1];
            valid[idx] = !alloc_squashed;
            cmt[idx]   = 1'b0;
            dead[idx]  = 1'b0;
            dv[idx]    = alloc_kind_is == KIND_LR ||
                         (sd_valid && sd_tag == alloc_tag_is && alloc_kind_is != KIND_LR);
            slot_store_q[idx] <= alloc_kind_is == KIND_STORE;
            slot_aged_q[idx]  <= 1'b0;
            slot_watch_q[idx] <= hit0 || hit1;
            slot_which_q[idx] <= hit1;
            slot_tag_q[idx]   <= alloc_tag_is;
            slot_off_q[idx]   <= alloc_off_is;
            slot_byte_q[idx]  <= value_byte(sd_data, alloc_off_is, hit1 ? watch_byte1 : watch_byte0);
            slot_stamp_q[idx] <= stamp_q;
          end
        end
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (!(alloc_valid_is && (IDX_W'(i) == alloc_idx_is ||
                                 (alloc_two_is && IDX_W'(i) == alloc_idx_is + IDX_W'(1))))) begin
          slot_aged_q[i] <= 1'b1;
        end
      end
      if (squashed != '0) begin
        if (survivor) stamp_q <= survivor_stamp + 8'd1;
      end else begin
        stamp_q <= stamp_q + 8'(alloc_valid_is && !alloc_squashed);
      end
      tail_q <= tail_q + (alloc_valid_is && !alloc_squashed ? (alloc_two_is ? PTR_W'(2) : PTR_W'(1)) : '0)
                - squashed;

      slot_valid_q <= valid;
      slot_cmt_q   <= cmt;
      slot_dead_q  <= dead;
      slot_dv_q    <= dv;

      // tags of the hart, restarting at the squash point
      if (sq_valid) begin
        next_tag_q <= sq_from;
      end else begin
        next_tag_q <= next_tag_q + 6'(alloc_valid_is) + 6'(tag_skip);
      end
    end
  end

  // ==========================================================================
  // Hart behaviour assumed
  // ==========================================================================

  logic [13:0] watch_dwaddr0_q;
  logic [2:0]  watch_byte0_q;
  logic [13:0] watch_dwaddr1_q;
  logic [2:0]  watch_byte1_q;

  always_ff @(posedge clk) begin
    watch_dwaddr0_q <= watch_dwaddr0;
    watch_byte0_q   <= watch_byte0;
    watch_dwaddr1_q <= watch_dwaddr1;
    watch_byte1_q   <= watch_byte1;
  end

  logic       sd_known;
  logic [5:0] oldest_tag;

  always_comb begin
    sd_known = sd_valid && alloc_valid_is && sd_tag == alloc_tag_is && alloc_kind_is != KIND_LR;
    for (int i = 0; i < DEPTH; i++) begin
      if (slot_valid_q[i] && !slot_cmt_q[i] && !slot_dv_q[i] && slot_tag_q[i] == sd_tag) begin
        sd_known = 1'b1;
      end
    end
    oldest_tag = (cmt_q != tail_q) ? slot_tag_q[cmt_q[IDX_W-1:0]] : next_tag_q;
  end

  always_comb begin
    if (rst_ni) begin
      // watched bytes are fixed, in two different words of a small address range
      assume (watch_dwaddr0 == watch_dwaddr0_q && watch_byte0 == watch_byte0_q);
      assume (watch_dwaddr1 == watch_dwaddr1_q && watch_byte1 == watch_byte1_q);
      assume (watch_dwaddr0 != watch_dwaddr1);
      assume (alloc_dwaddr_is[13:2] == 12'd0);

      // Every store writes its own stamp into all four bytes, so a value seen
      // on the lane names the store it came from. Lane alignment is left to
      // simulation.
      if (alloc_valid_is && sd_valid && sd_tag == alloc_tag_is) begin
        assume (sd_data == {4{stamp_q}});
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (sd_valid && slot_valid_q[i] && !slot_cmt_q[i] && !slot_dv_q[i] &&
            slot_tag_q[i] == sd_tag) begin
          assume (sd_data == {4{slot_stamp_q[i]}});
        end
      end

      // allocation within the room and the tag window
`ifdef CRW_FORMAL_BYTES
      // The byte check runs on plain stores. The control proof and
      // simulation cover atomics.
      assume (alloc_kind_is == KIND_STORE);
`endif

      // one op a cycle takes a tag
      assume (!(alloc_valid_is && tag_skip));
      if (alloc_valid_is || tag_skip) begin
        assume (6'(next_tag_q - oldest_tag) < 6'd24);
      end
      if (alloc_valid_is) begin
        assume (alloc_tag_is == next_tag_q);
        assume (used + (alloc_two_is ? PTR_W'(2) : PTR_W'(1)) <= PTR_W'(DEPTH));
        assume (alloc_mask0_is != 8'h00);
        if (alloc_two_is) begin
          assume (alloc_kind_is == KIND_STORE && alloc_mask1_is != 8'h00);
        end
        if (alloc_kind_is != KIND_STORE) begin
          assume (alloc_mask0_is == 8'h0f || alloc_mask0_is == 8'hf0);
        end
      end

      // data only for live entries still waiting for it
      if (sd_valid) assume (sd_known);

      // commit of the oldest uncommitted entry in order, after its data and
      // no earlier than its check
      if (cmt_valid) begin
        assume (cmt_q != tail_q && slot_valid_q[cmt_idx] && slot_dv_q[cmt_idx] &&
                slot_aged_q[cmt_idx] && cmt_tag == slot_tag_q[cmt_idx]);
      end

      // squash within the tag window
      if (sq_valid) begin
        assume (6'(next_tag_q + 6'(alloc_valid_is) - sq_from) < 6'd32);
      end

      // the check result comes in the cycle after allocation
      if (kill_valid_bk) assume (alloc_valid_q);

      assume (!atom_slot_is || atom_req);
      assume ((st_gnt_is & ~st_valid_is) == 2'b00);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [IDX_W-1:0] head_idx;
  assign head_idx = stb_head_ptr[IDX_W-1:0];

  // ---------------------------------------------------------------- fill-ahead candidates
  // By the records, every slot from head + 1 up to a candidate is a committed
  // store that passed its check. A candidate 0 that is offered becomes the
  // head when the head leaves.
  logic [1:0]       pf_plain;
  logic             pf_first_q;
  logic [PTR_W-1:0] pf_head_q;

  always_comb begin
    logic run;
    run = 1'b1;
    for (int c = 0; c < 2; c++) begin
      logic [IDX_W-1:0] idx;
      idx         = head_idx + IDX_W'(c + 1);
      run         = run && c + 1 < DEPTH && waiting[idx] && slot_valid_q[idx] &&
                    slot_store_q[idx] && !slot_dead_q[idx];
      pf_plain[c] = run;
    end
  end

  always_ff @(posedge clk) begin
    pf_first_q <= rst_ni && pf_valid_is[1:0] != 2'b00;
    pf_head_q  <= stb_head_ptr;
  end

  always_comb begin
    if (rst_ni) begin
      // ---------------------------------------------------------------- pointers
      a_tail:         assert (stb_tail_ptr == tail_q && alloc_idx_is == tail_q[IDX_W-1:0]);
      a_order:        assert (PTR_W'(cmt_q - stb_head_ptr) <= PTR_W'(tail_q - stb_head_ptr) &&
                              PTR_W'(tail_q - stb_head_ptr) <= PTR_W'(DEPTH));
      a_commit_ptr:   assert (dut.cmt_ptr_q == cmt_q);
      a_occupancy:    assert (stb_empty == (stb_tail_ptr == stb_head_ptr) &&
                              st_full == (PTR_W'(stb_tail_ptr - stb_head_ptr) == PTR_W'(DEPTH)) &&
                              stb_room[0] == (PTR_W'(stb_tail_ptr - stb_head_ptr) < PTR_W'(DEPTH)) &&
                              stb_room[1] == (PTR_W'(stb_tail_ptr - stb_head_ptr) < PTR_W'(DEPTH - 1)));

      // ---------------------------------------------------------------- committed entries stay
      a_committed_kept: assert ((waiting & ~(dut.valid_q & dut.committed_q)) == '0);

      // ---------------------------------------------------------------- store lane
      a_lane_live:    assert (st_valid_is == 2'b00 ||
                              (waiting[head_idx] && slot_valid_q[head_idx] &&
                               !slot_dead_q[head_idx] && slot_dv_q[head_idx]));

      // ---------------------------------------------------------------- fill-ahead candidates
      a_pf_record:    assert ((pf_valid_is[1:0] == 2'b00 || pf_plain[0]) &&
                              (pf_valid_is[3:2] == 2'b00 || pf_plain[1]));
      a_pf_step:      assert (!pf_first_q || stb_head_ptr == pf_head_q ||
                              stb_head_ptr == PTR_W'(pf_head_q + PTR_W'(1)));

      // ---------------------------------------------------------------- committed bytes
`ifdef CRW_FORMAL_BYTES
      a_byte_order0:  assert (!seen[0] || seen_ok[0]);
      a_byte_order1:  assert (!seen[1] || seen_ok[1]);
      a_byte_kept:    assert (stb_head_ptr != cmt_q || queue_count_q == '0);
      a_queue_bound:  assert (queue_count_q <= PTR_W'(DEPTH));
`endif
    end
  end

`ifndef CRW_FORMAL_BYTES
  // ==========================================================================
  // Lane seen by the crossbar
  // ==========================================================================

  // The records below are those the crossbar harness keeps for one hart, so
  // each assertion is one of its lane assumptions, stated at these ports. An
  // AMO is tracked from the first cycle it is shown rather than from its fill
  // grant, because the crossbar fills only a half that is shown.
  localparam logic [1:0] KIND_AMO = 2'd3;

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
  logic        lane_idle_q;

  assign leave = st_gnt_is != 2'b00 && (st_valid_is & ~st_gnt_is) == 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      head_act_q   <= 1'b0;
      cand_act_q   <= '0;
      atom_phase_q <= 1'b0;
      st_wait_q    <= 2'b00;
      st_done_q    <= 2'b00;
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
    end
    st_dwaddr_q <= st_dwaddr_is;
    st_kind_q   <= st_kind_is;
    lane_idle_q <= st_valid_is == 2'b00;
  end

  always_comb begin
    if (rst_ni) begin
      // an entry leaves the head only with a grant
      a_head_kept:   assert (!head_act_q || st_valid_is == 2'b00 ||
                             (st_dwaddr_is == head_addr_q && st_kind_is == head_kind_q &&
                              (st_wmask_is & head_mask_q) == head_mask_q &&
                              (head_kind_q == KIND_STORE || st_valid_is == head_half_q)));
      a_cand0_kept:  assert (!cand_act_q[0] ||
                             (pf_valid_is[1:0] != 2'b00 && pf_dwaddr_is[13:0] == cand_addr_q[0] &&
                              (pf_wmask_is[7:0] & cand_mask_q[0]) == cand_mask_q[0]));
      a_cand1_kept:  assert (!cand_act_q[1] ||
                             (pf_valid_is[3:2] != 2'b00 && pf_dwaddr_is[27:14] == cand_addr_q[1] &&
                              (pf_wmask_is[15:8] & cand_mask_q[1]) == cand_mask_q[1]));

      // a mask grows only while no younger candidate is shown
      a_head_grows:  assert (!head_act_q || st_valid_is == 2'b00 || head_grow_q ||
                             st_wmask_is == head_mask_q);
      a_cand0_grows: assert (!cand_act_q[0] || cand_grow_q[0] || pf_wmask_is[7:0] == cand_mask_q[0]);
      a_cand1_grows: assert (!cand_act_q[1] || cand_grow_q[1] || pf_wmask_is[15:8] == cand_mask_q[1]);

      // a filled AMO stays with its address and half
      a_amo_kept:    assert (!atom_phase_q ||
                             (st_dwaddr_is == st_dwaddr_q && st_kind_is == KIND_AMO &&
                              !st_valid_is[!atom_half_q]));

      // Further lane behaviour the crossbar proof assumes: a store half stays
      // until granted, a granted half stays off while the other waits, a
      // store head shows every half with bytes not yet written, an atomic
      // uses one half, and candidates form a run that shows its halves.
      a_head_waits:  assert ((st_wait_q & ~st_valid_is) == 2'b00 &&
                             (st_wait_q == 2'b00 ||
                              (st_dwaddr_is == st_dwaddr_q && st_kind_is == st_kind_q)));
      a_head_once:   assert ((st_valid_is & st_done_q) == 2'b00);
      a_head_halves: assert (st_kind_is != KIND_STORE || st_valid_is == 2'b00 ||
                             st_valid_is == ({st_wmask_is[7:4] != 4'h0, st_wmask_is[3:0] != 4'h0} &
                                             ~st_done_q));
      a_head_single: assert (st_kind_is == KIND_STORE || st_valid_is != 2'b11);
      a_cand_run:    assert ((pf_valid_is[3:2] == 2'b00 || pf_valid_is[1:0] != 2'b00) &&
                             (pf_valid_is[1:0] == 2'b00 ||
                              pf_valid_is[1:0] == {pf_wmask_is[7:4] != 4'h0, pf_wmask_is[3:0] != 4'h0}) &&
                             (pf_valid_is[3:2] == 2'b00 ||
                              pf_valid_is[3:2] == {pf_wmask_is[15:12] != 4'h0, pf_wmask_is[11:8] != 4'h0}));
    end
  end
`endif

  // ---------------------------------------------------------------- induction helpers
  // Every slot between head and tail matches its record, every other slot is
  // free, and the uncommitted tags rise toward the next tag.
  logic [DEPTH-1:0] live;
  logic [5:0]       distance [0:DEPTH-1];

  always_comb begin
    live = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (PTR_W'(k) < PTR_W'(tail_q - stb_head_ptr)) live[stb_head_ptr[IDX_W-1:0]+IDX_W'(k)] = 1'b1;
    end
    for (int i = 0; i < DEPTH; i++) begin
      distance[i] = next_tag_q - slot_tag_q[i];
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    localparam int Next = (i + 1) % DEPTH;
    localparam int After = (i + 2) % DEPTH;

    always_comb begin
      if (rst_ni) begin
        a_slot_free:   assert (live[i] || (!dut.valid_q[i] && (!slot_valid_q[i] || slot_cmt_q[i])));
        a_slot_record: assert (!live[i] ||
                               (dut.valid_q[i] && dut.committed_q[i] == slot_cmt_q[i] &&
                                slot_valid_q[i] && slot_cmt_q[i] == waiting[i] &&
                                dut.tag_q[i*6+:6] == slot_tag_q[i] &&
                                dut.dead_q[i] == slot_dead_q[i] &&
                                dut.dv_q[i] == slot_dv_q[i] &&
                                (dut.kind_q[i*2+:2] == KIND_STORE) == slot_store_q[i]));
        a_slot_tag:    assert (!live[i] || slot_cmt_q[i] ||
                               (distance[i] != 6'd0 && distance[i] <= 6'd24 &&
                                (Next == int'(tail_q[IDX_W-1:0]) || !live[Next] ||
                                 distance[Next] <= distance[i])));
        a_slot_three:  assert (!live[i] || !live[Next] || !live[After] ||
                               Next == int'(tail_q[IDX_W-1:0]) ||
                               After == int'(tail_q[IDX_W-1:0]) || slot_cmt_q[i] ||
                               distance[After] < distance[i]);
        // the two entries of one store share their check result
        a_slot_pair:   assert (!live[i] || !live[Next] || Next == int'(tail_q[IDX_W-1:0]) ||
                               slot_tag_q[i] != slot_tag_q[Next] || slot_cmt_q[i] ||
                               slot_dead_q[i] == slot_dead_q[Next]);
      end
    end
  end

`ifndef CRW_FORMAL_BYTES
  // ---------------------------------------------------------------- lane helpers
  // The records match the slots they name. The merge target is the youngest
  // committed slot with bytes, so a slot with bytes behind it keeps its mask.
  // A slot has only its empty halves done, and the head also the half granted
  // while the other waits.
  logic [IDX_W-1:0] lane_pos  [0:DEPTH-1];
  logic [IDX_W-1:0] last_pos;
  logic [1:0]       lane_run;
  logic [IDX_W-1:0] cand_idx  [0:1];
  logic [IDX_W-1:0] head_next;
  logic [1:0]       bare      [0:DEPTH-1];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      lane_pos[i] = IDX_W'(i) - head_idx;
      bare[i]     = {dut.mask_q[i*8+4+:4] == 4'h0, dut.mask_q[i*8+:4] == 4'h0};
    end
    last_pos  = dut.last_idx_q - head_idx;
    head_next = head_idx + IDX_W'(1);
    for (int c = 0; c < 2; c++) begin
      logic [IDX_W-1:0] idx;
      idx         = head_idx + IDX_W'(c + 1);
      cand_idx[c] = idx;
      lane_run[c] = (c == 0 || lane_run[0]) && c + 1 < DEPTH && waiting[idx] &&
                    !dut.empty_q[idx] && !dut.dead_q[idx] && dut.kind_q[idx*2+:2] == KIND_STORE;
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_head:  assert (!head_act_q ||
                       (waiting[head_idx] && !dut.empty_q[head_idx] && !dut.dead_q[head_idx] &&
                        dut.dwaddr_q[head_idx*14+:14] == head_addr_q &&
                        dut.kind_q[head_idx*2+:2] == head_kind_q &&
                        (head_mask_q & ~dut.mask_q[head_idx*8+:8]) == 8'h00 &&
                        (dut.mask_q[head_idx*8+:8] == head_mask_q ||
                         (head_grow_q && head_kind_q == KIND_STORE && waiting[head_next] &&
                          dut.empty_q[head_next])) &&
                        (head_kind_q == KIND_STORE || head_half_q == ~dut.done_q[head_idx*2+:2])));
      h_amo:   assert (!atom_phase_q ||
                       (waiting[head_idx] && dut.kind_q[head_idx*2+:2] == KIND_AMO &&
                        dut.dwaddr_q[head_idx*14+:14] == st_dwaddr_q &&
                        dut.done_q[head_idx*2 + !atom_half_q]));
      h_wait:  assert (st_wait_q == 2'b00 ||
                       (waiting[head_idx] && dut.kind_q[head_idx*2+:2] == KIND_STORE &&
                        st_kind_q == KIND_STORE && dut.dwaddr_q[head_idx*14+:14] == st_dwaddr_q &&
                        (st_wait_q & dut.done_q[head_idx*2+:2]) == 2'b00));
      h_once:  assert (st_done_q == 2'b00 ||
                       (waiting[head_idx] && dut.kind_q[head_idx*2+:2] == KIND_STORE &&
                        st_done_q != 2'b11 && dut.done_q[head_idx*2+:2] == st_done_q &&
                        (st_done_q & bare[head_idx]) == 2'b00));
      h_last:  assert (dut.last_valid_q ? waiting[dut.last_idx_q] && !dut.empty_q[dut.last_idx_q]
                                        : waiting == '0);
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_lane_cand
    always_comb begin
      if (rst_ni) begin
        h_cand: assert (!cand_act_q[c] ||
                        (lane_run[c] &&
                         dut.dwaddr_q[cand_idx[c]*14+:14] == cand_addr_q[c] &&
                         (cand_mask_q[c] & ~dut.mask_q[cand_idx[c]*8+:8]) == 8'h00 &&
                         (cand_grow_q[c] || dut.mask_q[cand_idx[c]*8+:8] == cand_mask_q[c])));
      end
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_lane_slot
    localparam int Next = (i + 1) % DEPTH;

    always_comb begin
      if (rst_ni) begin
        h_behind: assert (!dut.last_valid_q || !waiting[i] || lane_pos[i] <= last_pos ||
                          dut.empty_q[i]);
        h_done:   assert (!live[i] || dut.empty_q[i] ||
                          (dut.done_q[i*2+:2] != 2'b11 &&
                           dut.done_q[i*2+:2] == (IDX_W'(i) == head_idx ? bare[i] | st_done_q
                                                                       : bare[i])));
        h_fresh:  assert (!live[i] || waiting[i] || !dut.empty_q[i]);
        h_data:   assert (!waiting[i] || dut.dv_q[i]);
        h_pair:   assert (!live[i] || !live[Next] || Next == int'(tail_q[IDX_W-1:0]) ||
                          slot_tag_q[i] != slot_tag_q[Next] || slot_cmt_q[i] ||
                          slot_dv_q[i] == slot_dv_q[Next]);
        h_single: assert (!live[i] || dut.kind_q[i*2+:2] == KIND_STORE ||
                          dut.mask_q[i*8+:8] == 8'h0f || dut.mask_q[i*8+:8] == 8'hf0);
      end
    end
  end
`endif

  // ---------------------------------------------------------------- reach
  // The head counts as wrapped once it has passed the last slot, so every
  // slot has been used and freed at least once.
  logic wrapped_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) wrapped_q <= 1'b0;
    else if (stb_head_ptr[PTR_W-1]) wrapped_q <= 1'b1;
  end

`ifndef CRW_FORMAL_BYTES
  always_comb begin
    if (rst_ni) begin
      c_full:        cover (st_full && wrapped_q);
      c_squash_full: cover (st_full && wrapped_q && sq_valid && dut.squashed != '0);
      c_head_grows:  cover (head_act_q && st_valid_is != 2'b00 && st_wmask_is != head_mask_q);
      c_cand_grows:  cover (cand_act_q[0] && pf_wmask_is[7:0] != cand_mask_q[0]);
      c_handover:    cover (leave && pf_valid_is[1:0] != 2'b00 && pf_valid_is[3:2] != 2'b00);
      c_amo_back:    cover (atom_phase_q && st_valid_is != 2'b00 && lane_idle_q);
    end
  end
`endif

`ifdef CRW_FORMAL_BYTES
  always_comb begin
    if (rst_ni) begin
      c_byte_full:   cover (st_full && wrapped_q && queue_count_q >= PTR_W'(2));
      c_byte_merged: cover ((seen[0] && seen_pop[0] >= PTR_W'(2)) || (seen[1] && seen_pop[1] >= PTR_W'(2)));
      c_byte_squash: cover (wrapped_q && queue_count_q != '0 && dut.squashed != '0 &&
                            (dut.dead_q & dut.valid_q) != '0);
    end
  end

  // ---------------------------------------------------------------- byte helpers
  // A committed slot with bytes holds a group: itself and the merged slots
  // that follow it. A watched byte stays queued while the holder of its group
  // still holds the byte, and the holder carries the youngest value. Stamps
  // rise in slot order, so the youngest is the only match. Every term is
  // written per slot, so no index depends on the head.
  logic [IDX_W-1:0] position    [0:DEPTH-1];
  logic [DEPTH-1:0] holds;
  logic [DEPTH-1:0] bytes_slot;
  logic [DEPTH-1:0] holder_of   [0:DEPTH-1];
  logic [DEPTH-1:0] queued;
  logic [PTR_W-1:0] group_count [0:DEPTH-1];
  logic [7:0]       group_byte  [0:DEPTH-1];
  logic [7:0]       stamp_age   [0:DEPTH-1];

  function automatic logic [2:0] watch_byte_of(input logic which);
    return which ? watch_byte1 : watch_byte0;
  endfunction

  function automatic logic [13:0] watch_dwaddr_of(input logic which);
    return which ? watch_dwaddr1 : watch_dwaddr0;
  endfunction

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic       which;
      logic [2:0] byte_at;
      which         = dut.dwaddr_q[i*14+:14] == watch_dwaddr1;
      byte_at       = watch_byte_of(which);
      position[i]   = IDX_W'(i) - head_idx;
      holds[i]      = dut.dwaddr_q[i*14+:14] == watch_dwaddr_of(which) &&
                      dut.mask_q[i*8+byte_at] && !dut.done_q[i*2+byte_at[2]];
      bytes_slot[i] = waiting[i] && !dut.empty_q[i];
      stamp_age[i]  = stamp_q - slot_stamp_q[i];
    end

    // holder: back from the slot over merged slots, never past the head
    for (int i = 0; i < DEPTH; i++) begin
      logic open;
      open         = 1'b1;
      holder_of[i] = '0;
      for (int k = 0; k < DEPTH; k++) begin
        int back;
        back = (i + DEPTH - k) % DEPTH;
        if (open) begin
          if (bytes_slot[back]) begin
            holder_of[i][back] = 1'b1;
            open               = 1'b0;
          end else if (!waiting[back] || !dut.empty_q[back] || position[back] == '0) begin
            open = 1'b0;
          end
        end
      end
      queued[i] = waiting[i] && slot_watch_q[i] && (holder_of[i] & holds) != '0;
    end

    // group: forward from its holder over merged slots
    for (int j = 0; j < DEPTH; j++) begin
      logic open;
      group_count[j] = PTR_W'(queued[j]);
      group_byte[j]  = queued[j] ? slot_byte_q[j] : 8'h00;
      open           = 1'b1;
      for (int k = 1; k < DEPTH; k++) begin
        int ahead;
        ahead = (j + k) % DEPTH;
        if (!waiting[ahead] || !dut.empty_q[ahead] || position[ahead] == '0) open = 1'b0;
        if (open && queued[ahead]) begin
          group_count[j] = group_count[j] + PTR_W'(1);
          group_byte[j]  = slot_byte_q[ahead];
        end
      end
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_byte
    localparam int Next = (i + 1) % DEPTH;

    logic        which;
    logic [2:0]  byte_at;
    logic [13:0] holder_dwaddr;
    logic        holder_bit;

    always_comb begin
      which         = slot_which_q[i];
      byte_at       = watch_byte_of(which);
      holder_dwaddr = '0;
      holder_bit    = 1'b0;
      for (int j = 0; j < DEPTH; j++) begin
        if (holder_of[i][j]) begin
          holder_dwaddr = holder_dwaddr | dut.dwaddr_q[j*14+:14];
          holder_bit    = holder_bit | dut.mask_q[j*8+byte_at];
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        // committed slots and their groups
        b_member:  assert (!waiting[i] || !dut.empty_q[i] ||
                           (holder_of[i] != '0 && dut.dwaddr_q[i*14+:14] == holder_dwaddr));
        b_watched: assert (!waiting[i] || !slot_watch_q[i] ||
                           (dut.dwaddr_q[i*14+:14] == watch_dwaddr_of(which) && holder_bit &&
                            slot_byte_q[i] == slot_stamp_q[i]));
        b_group:   assert (!bytes_slot[i] ||
                           (holds[i] == (group_count[i] != '0) &&
                            (!holds[i] ||
                             dut.data_q[i*64+watch_byte_of(dut.dwaddr_q[i*14+:14] == watch_dwaddr1)*8+:8]
                                 == group_byte[i])));

        // uncommitted slots keep their allocation fields
        b_store:   assert (!live[i] || (slot_store_q[i] &&
                                        (dut.empty_q[i] || dut.mask_q[i*8+:8] != 8'h00)));
        b_fresh:   assert (!live[i] || slot_cmt_q[i] ||
                           (!dut.empty_q[i] &&
                            dut.done_q[i*2+:2] == {~|dut.mask_q[i*8+4+:4], ~|dut.mask_q[i*8+:4]} &&
                            slot_watch_q[i] ==
                                ((dut.dwaddr_q[i*14+:14] == watch_dwaddr0 && dut.mask_q[i*8+watch_byte0]) ||
                                 (dut.dwaddr_q[i*14+:14] == watch_dwaddr1 && dut.mask_q[i*8+watch_byte1])) &&
                            slot_which_q[i] ==
                                (dut.dwaddr_q[i*14+:14] == watch_dwaddr1 && dut.mask_q[i*8+watch_byte1]) &&
                            (!slot_dv_q[i] ||
                             (slot_byte_q[i] == slot_stamp_q[i] &&
                              dut.data_q[i*64+:64] == {8{slot_stamp_q[i]}}))));

        // the two slots of one store share stamp, tag and data state
        b_pair:    assert (!live[i] || !live[Next] || Next == int'(tail_q[IDX_W-1:0]) ||
                           ((slot_stamp_q[i] != slot_stamp_q[Next] ||
                             (slot_tag_q[i] == slot_tag_q[Next] &&
                              dut.dwaddr_q[Next*14+:14] == dut.dwaddr_q[i*14+:14] + 14'd1 &&
                              slot_cmt_q[i] == slot_cmt_q[Next] &&
                              (slot_cmt_q[i] || slot_dv_q[i] == slot_dv_q[Next]))) &&
                            (slot_cmt_q[i] || slot_cmt_q[Next] ||
                             slot_tag_q[i] != slot_tag_q[Next] ||
                             slot_stamp_q[i] == slot_stamp_q[Next])));

        // stamps fall in age from head to tail, equal only for the two
        // slots of one store, and no older than the slots behind them
        b_stamp:   assert (!live[i] ||
                           (stamp_age[i] != 8'd0 &&
                            stamp_age[i] <= 8'(PTR_W'(tail_q - stb_head_ptr) - PTR_W'(position[i])) &&
                            (!live[Next] || Next == int'(tail_q[IDX_W-1:0]) ||
                             stamp_age[Next] == stamp_age[i] - 8'd1 ||
                             (stamp_age[Next] == stamp_age[i] &&
                              dut.dwaddr_q[Next*14+:14] != dut.dwaddr_q[i*14+:14]))));
      end
    end
  end

  // ---------------------------------------------------------------- queue helper
  // The queue holds the bytes of the queued slots, in slot order from the
  // head.
  logic [PTR_W-1:0] listed_count;
  logic [DEPTH-1:0] listed_which;
  logic [7:0]       listed_byte [0:DEPTH-1];
  logic             queue_match;

  always_comb begin
    listed_count = '0;
    listed_which = '0;
    for (int m = 0; m < DEPTH; m++) listed_byte[m] = 8'h00;
    for (int k = 0; k < DEPTH; k++) begin
      logic [IDX_W-1:0] slot;
      slot = head_idx + IDX_W'(k);
      if (queued[slot]) begin
        listed_which[IDX_W'(listed_count)] = slot_which_q[slot];
        listed_byte[IDX_W'(listed_count)]  = slot_byte_q[slot];
        listed_count                       = listed_count + PTR_W'(1);
      end
    end
    queue_match = queue_count_q == listed_count;
    for (int m = 0; m < DEPTH; m++) begin
      if (PTR_W'(m) < listed_count &&
          (queue_which_q[m] != listed_which[m] || queue_byte_q[m] != listed_byte[m])) begin
        queue_match = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      b_queue: assert (queue_match);

      // merge target is the youngest committed slot with bytes
      b_last:  assert (dut.last_valid_q
                       ? (bytes_slot[dut.last_idx_q] &&
                          (holder_of[IDX_W'(cmt_q - PTR_W'(1))] == (DEPTH'(1) << dut.last_idx_q)))
                       : cmt_q == stb_head_ptr);
    end
  end
`endif

endmodule
