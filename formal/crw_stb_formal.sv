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
    input logic        pass_valid_bk,
    input logic        cmt_valid,
    input logic [5:0]  cmt_tag,
    input logic        sq_valid,
    input logic [5:0]  sq_from,
    input logic        atom_slot_is,
    input logic [1:0]  st_gnt_is,
    input logic [1:0]  st_fgnt_is,
    input logic [1:0]  nx_gnt_is,
    input logic [7:0]  pf_gnt_is,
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
  logic [1:0]  st_fill_is;
  logic [1:0]  st_ripe_is;
  logic [1:0]  st_freg_is;
  logic [1:0]  st_wo_freg_is;
  logic [1:0]  st_fwait_is;
  logic [15:0] st_frel_is;
  logic [1:0]  nx_valid_is;
  logic [13:0] nx_dwaddr_is;
  logic [63:0] nx_wdata_is;
  logic [7:0]  nx_wmask_is;
  logic [1:0]  nx_fill_is;
  logic [1:0]  nx_freg_is;
  logic [7:0]  pf_valid_is;
  logic [55:0] pf_dwaddr_is;
  logic [7:0]  pf_freg_is;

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
      .pass_valid_bk  (pass_valid_bk),
      .pass_idx_bk    (alloc_idx_q),
      .pass_two_bk    (alloc_two_q),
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
      .st_fill_is     (st_fill_is),
      .st_ripe_is     (st_ripe_is),
      .st_freg_is     (st_freg_is),
      .st_wo_freg_is  (st_wo_freg_is),
      .st_fwait_is    (st_fwait_is),
      .st_frel_is     (st_frel_is),
      .st_gnt_is      (st_gnt_is),
      .st_fgnt_is     (st_fgnt_is),
      .st_held_is     (st_held_is),
      .nx_valid_is    (nx_valid_is),
      .nx_dwaddr_is   (nx_dwaddr_is),
      .nx_wdata_is    (nx_wdata_is),
      .nx_wmask_is    (nx_wmask_is),
      .nx_fill_is     (nx_fill_is),
      .nx_freg_is     (nx_freg_is),
      .nx_gnt_is      (nx_gnt_is),
      .pf_valid_is    (pf_valid_is),
      .pf_dwaddr_is   (pf_dwaddr_is),
      .pf_freg_is     (pf_freg_is),
      .pf_gnt_is      (pf_gnt_is)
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
  logic [DEPTH-1:0] slot_pass_q;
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
  // Drain event 0 is the head, event 1 the second entry, written in that
  // order. Each names at most one watched byte, because the two watched
  // bytes lie in different words.
  logic [1:0]       ev_hit;
  logic [1:0]       ev_which;
  logic [7:0]       ev_byte [0:1];
  logic [1:0]       ev_ok;
  logic [PTR_W-1:0] ev_pop  [0:1];
  logic [PTR_W-1:0] popped;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [13:0] dwaddr;
      logic [7:0]  mask;
      logic [63:0] data;
      logic [1:0]  lane;
      logic        store;
      logic [1:0]  hit;
      dwaddr = k ? nx_dwaddr_is : st_dwaddr_is;
      mask   = k ? nx_wmask_is : st_wmask_is;
      data   = k ? nx_wdata_is : st_wdata_is;
      lane   = k ? nx_valid_is & nx_gnt_is : st_valid_is & st_gnt_is;
      store  = k || st_kind_is == KIND_STORE;
      hit[0] = store && dwaddr == watch_dwaddr0 && mask[watch_byte0] && lane[watch_byte0[2]];
      hit[1] = store && dwaddr == watch_dwaddr1 && mask[watch_byte1] && lane[watch_byte1[2]];
      ev_hit[k]   = hit != 2'b00;
      ev_which[k] = hit[1];
      ev_byte[k]  = data[(hit[1] ? watch_byte1 : watch_byte0)*8+:8];
    end

    // The value drained must be the oldest queued value of this byte, or a
    // younger one when the older ones were merged away. No other byte may be
    // passed over. The second event searches what the first left.
    popped = '0;
    for (int k = 0; k < 2; k++) begin
      logic found;
      logic blocked;
      found     = 1'b0;
      blocked   = 1'b0;
      ev_pop[k] = popped;
      for (int m = 0; m < DEPTH; m++) begin
        if (PTR_W'(m) >= popped && PTR_W'(m) < queue_count_q && !found && !blocked) begin
          if (queue_which_q[m] != ev_which[k]) begin
            blocked = 1'b1;
          end else if (queue_byte_q[m] == ev_byte[k]) begin
            found     = 1'b1;
            ev_pop[k] = PTR_W'(m + 1);
          end
        end
      end
      ev_ok[k] = found;
      if (ev_hit[k] && found) popped = ev_pop[k];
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
      slot_pass_q   <= '0;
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
      logic [DEPTH-1:0] pass;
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
      pass  = slot_pass_q;
      if (pass_valid_bk) begin
        pass[alloc_idx_q] = 1'b1;
        if (alloc_two_q) pass[alloc_idx_q+IDX_W'(1)] = 1'b1;
      end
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
      if (popped != '0) begin
        for (int m = 0; m < DEPTH; m++) begin
          if (m + popped < DEPTH) begin
            which[m] = which[m+popped];
            bytes[m] = bytes[m+popped];
          end
        end
        count = count - popped;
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
            pass[idx]  = 1'b0;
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
      slot_pass_q  <= pass;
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

  // ---------------------------------------------------------------- grants by bank
  // Events 0 to 1 are the head's grants, 2 to 3 its fills, 4 to 11 the
  // candidate fills and 12 to 13 the second's writes.
  localparam logic [1:0] KIND_AMO_K = 2'd3;

  logic [13:0] gnt_used;
  logic [2:0]  gnt_bank [0:13];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      gnt_used[e]      = st_gnt_is[e];
      gnt_bank[e]      = {st_dwaddr_is[1:0], 1'(e)};
      gnt_used[2+e]    = st_fgnt_is[e];
      gnt_bank[2+e]    = {st_dwaddr_is[1:0], 1'(e)};
      gnt_used[12+e]   = nx_gnt_is[e];
      gnt_bank[12+e]   = {nx_dwaddr_is[1:0], 1'(e)};
    end
    for (int j = 0; j < 8; j++) begin
      gnt_used[4+j]    = pf_gnt_is[j];
      gnt_bank[4+j]    = {pf_dwaddr_is[(j/2)*14+:2], 1'(j % 2)};
    end
  end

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

      // the check result comes in the cycle after allocation, a fault or a pass
      if (kill_valid_bk) assume (alloc_valid_q);
      if (pass_valid_bk) assume (alloc_valid_q && !kill_valid_bk);

      assume (!atom_slot_is || atom_req);
      assume ((st_gnt_is & ~st_valid_is) == 2'b00);

      // Grants of the crossbar, as its proof shows them: a FILL only for a
      // half that needs one, has none and does not wait, a writing grant of
      // a filled half only when ripe, candidate fills only for candidates
      // shown, one grant per bank, and a second half only with the head's
      // last half.
      assume ((st_fgnt_is & ~st_valid_is) == 2'b00 && (st_fgnt_is & st_gnt_is) == 2'b00);
      for (int e = 0; e < 2; e++) begin
        if (st_fgnt_is[e]) begin
          assume (!st_fill_is[e] && !st_fwait_is[e] && (st_kind_is == KIND_AMO_K ||
                                     (st_kind_is == KIND_STORE && st_wmask_is[e*4+:4] != 4'hf)));
        end
        if (st_gnt_is[e] && (st_fill_is[e] || st_kind_is == KIND_AMO_K ||
                             (st_kind_is == KIND_STORE && st_wmask_is[e*4+:4] != 4'hf))) begin
          assume (st_fill_is[e] && st_ripe_is[e]);
        end
      end
      assume ((pf_gnt_is & ~pf_valid_is) == 8'h00);
      assume ((nx_gnt_is & ~nx_valid_is) == 2'b00);
      if (nx_gnt_is != 2'b00) begin
        assume (st_gnt_is != 2'b00 && (st_valid_is & ~st_gnt_is) == 2'b00);
      end
      for (int m = 0; m < 14; m++) begin
        for (int n = m + 1; n < 14; n++) begin
          assume (!(gnt_used[m] && gnt_used[n] && gnt_bank[m] == gnt_bank[n]));
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [IDX_W-1:0] head_idx;
  assign head_idx = stb_head_ptr[IDX_W-1:0];

  // ---------------------------------------------------------------- fill-ahead candidates
  // By the records, a candidate shown is a live store behind the head that
  // has passed its check and is not dead.
  logic [3:0] pf_passed;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      logic [IDX_W-1:0] idx;
      idx          = head_idx + IDX_W'(c + 1);
      pf_passed[c] = c + 1 < DEPTH && PTR_W'(c + 1) < PTR_W'(tail_q - stb_head_ptr) &&
                     slot_valid_q[idx] && slot_store_q[idx] && !slot_dead_q[idx] &&
                     (slot_pass_q[idx] || slot_cmt_q[idx]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // ---------------------------------------------------------------- pointers
      a_tail:         assert (stb_tail_ptr == tail_q && alloc_idx_is == tail_q[IDX_W-1:0]);
      a_order:        assert (PTR_W'(cmt_q - stb_head_ptr) <= PTR_W'(tail_q - stb_head_ptr) &&
                              PTR_W'(tail_q - stb_head_ptr) <= PTR_W'(DEPTH));
      a_commit_ptr:   assert (dut.cmt_ptr_q == cmt_q);
      a_lane_slot:    assert (dut.lane_head_slot_q == DEPTH'(1) << head_idx);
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
      a_pf_record:    assert ((pf_valid_is[1:0] == 2'b00 || pf_passed[0]) &&
                              (pf_valid_is[3:2] == 2'b00 || pf_passed[1]) &&
                              (pf_valid_is[5:4] == 2'b00 || pf_passed[2]) &&
                              (pf_valid_is[7:6] == 2'b00 || pf_passed[3]));

      // ---------------------------------------------------------------- committed bytes
`ifdef CRW_FORMAL_BYTES
      a_byte_order0:  assert (!(ev_hit[0] && !ev_which[0] && !ev_ok[0]) &&
                              !(ev_hit[1] && !ev_which[1] && !ev_ok[1]));
      a_byte_order1:  assert (!(ev_hit[0] && ev_which[0] && !ev_ok[0]) &&
                              !(ev_hit[1] && ev_which[1] && !ev_ok[1]));
      a_byte_kept:    assert (stb_head_ptr != cmt_q || queue_count_q == '0);
      a_queue_bound:  assert (queue_count_q <= PTR_W'(DEPTH));
`endif
    end
  end

`ifndef CRW_FORMAL_BYTES
  // ==========================================================================
  // Lane seen by the crossbar
  // ==========================================================================

  // Each assertion of this section is one of the lane assumptions of the
  // crossbar harness for one hart, stated at these ports. An AMO is tracked
  // from the first cycle it is shown rather than from its fill grant,
  // because the crossbar fills only a half that is shown.
  localparam logic [1:0] KIND_AMO = 2'd3;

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
  logic [1:0]  pair_done_q;
  logic        lane_idle_q;

  assign leave = st_gnt_is != 2'b00 && (st_valid_is & ~st_gnt_is) == 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      head_act_q   <= 1'b0;
      atom_phase_q <= 1'b0;
      st_wait_q    <= 2'b00;
      st_done_q    <= 2'b00;
      pair_done_q  <= 2'b00;
    end else begin
      if (leave) begin
        head_act_q  <= 1'b0;
        pair_done_q <= dut.second_leaves ? 2'b00 : nx_gnt_is & nx_valid_is;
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
    end
    st_dwaddr_q <= st_dwaddr_is;
    st_kind_q   <= st_kind_is;
    lane_idle_q <= st_valid_is == 2'b00;
  end

  always_comb begin
    if (rst_ni) begin
      // an entry leaves the head only with a grant, and its mask only grows
      a_head_kept:   assert (!head_act_q || st_valid_is == 2'b00 ||
                             (st_dwaddr_is == head_addr_q && st_kind_is == head_kind_q &&
                              (st_wmask_is & head_mask_q) == head_mask_q &&
                              (head_kind_q == KIND_STORE || st_valid_is == head_half_q)));

      // a filled AMO stays with its address and half
      a_amo_kept:    assert (!atom_phase_q ||
                             (st_dwaddr_is == st_dwaddr_q && st_kind_is == KIND_AMO &&
                              !st_valid_is[!atom_half_q]));

      // Further lane behaviour the crossbar proof assumes: a store half stays
      // until granted, a granted half stays off while the other waits, an
      // atomic uses one half, a fill phase belongs to a store or AMO and is
      // ripe one cycle after its fill at the earliest, and a second entry is
      // shown only behind a plain store head with one half left.
      a_head_waits:  assert ((st_wait_q & ~st_valid_is) == 2'b00 &&
                             (st_wait_q == 2'b00 ||
                              (st_dwaddr_is == st_dwaddr_q && st_kind_is == st_kind_q)));
      a_head_once:   assert ((st_valid_is & st_done_q) == 2'b00);
      a_head_single: assert (st_kind_is == KIND_STORE || st_valid_is != 2'b11);
      a_head_fill:   assert ((st_ripe_is & ~st_fill_is) == 2'b00 &&
                             (st_fill_is == 2'b00 || st_kind_is == KIND_STORE ||
                              st_kind_is == KIND_AMO));
      a_nx_last:     assert (nx_valid_is == 2'b00 || (st_kind_is == KIND_STORE && ^st_valid_is));
    end
  end

  // ==========================================================================
  // Pair write and fill ownership
  // ==========================================================================

  logic [IDX_W-1:0] second_idx;
  logic [1:0]       bare      [0:DEPTH-1];

  always_comb begin
    second_idx = head_idx + IDX_W'(1);
    for (int i = 0; i < DEPTH; i++) begin
      bare[i] = {dut.mask_q[i*8+4+:4] == 4'h0, dut.mask_q[i*8+:4] == 4'h0};
    end
  end

  // ---------------------------------------------------------------- second entry
  // The second is the slot after the head, and both are committed plain
  // stores that are neither dead nor merged slots. It shows only its halves
  // with bytes not yet written.
  always_comb begin
    if (rst_ni && nx_valid_is != 2'b00) begin
      a_nx_slot:   assert (DEPTH > 1 && waiting[head_idx] && waiting[second_idx] &&
                           slot_store_q[head_idx] && slot_store_q[second_idx] &&
                           !slot_dead_q[head_idx] && !slot_dead_q[second_idx] &&
                           !dut.empty_q[head_idx] && !dut.empty_q[second_idx] &&
                           slot_dv_q[second_idx] &&
                           nx_dwaddr_is == dut.dwaddr_q[second_idx*14+:14] &&
                           nx_wmask_is == dut.mask_q[second_idx*8+:8]);
      a_nx_halves: assert ((nx_valid_is & (bare[second_idx] | dut.done_q[second_idx*2+:2])) == 2'b00);
    end
  end

  // ---------------------------------------------------------------- fill ownership
  // Window position p is the slot head + p. A half needs a register at its
  // bank while its slot may fill (the head once committed or checked, a
  // store behind it once checked or committed, up to the first slot that
  // may not), it is not written, and it is a partial store half, an AMO
  // half or a half that holds a fill. A half of a word that an older half
  // in the window still needs waits for it. The two oldest needing halves
  // at a bank own the two registers.
  localparam int WINDOW = DEPTH < 5 ? DEPTH : 5;

  logic [DEPTH*2-1:0] need_ref;
  logic [DEPTH*2-1:0] owner_ref;
  logic [DEPTH-1:0]   in_window;

  always_comb begin
    logic             run;
    logic [DEPTH*2-1:0] first;
    need_ref  = '0;
    owner_ref = '0;
    in_window = '0;
    first     = '0;
    run       = 1'b1;
    for (int p = 0; p < WINDOW; p++) begin
      logic [IDX_W-1:0] slot;
      logic             may;
      logic [1:0]       kind;
      slot = head_idx + IDX_W'(p);
      kind = dut.kind_q[slot*2+:2];
      if (PTR_W'(p) >= PTR_W'(tail_q - stb_head_ptr)) run = 1'b0;
      if (p == 0) begin
        may = run && !slot_dead_q[slot] && !dut.empty_q[slot] &&
              ((slot_cmt_q[slot] && kind != KIND_LR) || (slot_pass_q[slot] && slot_store_q[slot]));
      end else begin
        run = run && (dut.empty_q[slot] ||
                      (!slot_dead_q[slot] && (slot_pass_q[slot] || slot_cmt_q[slot]) &&
                       slot_store_q[slot]));
        may = run && !dut.empty_q[slot];
      end
      in_window[slot] = may;
      for (int e = 0; e < 2; e++) begin
        logic [3:0] bytes;
        bytes = dut.mask_q[slot*8+e*4+:4];
        first[slot*2+e] = may && !dut.done_q[slot*2+e] &&
                          ((bytes != 4'h0 && (kind == KIND_AMO ||
                                              (kind == KIND_STORE && bytes != 4'hf))) ||
                           dut.fdone_q[slot*2+e]);
      end
    end
    for (int p = 0; p < WINDOW; p++) begin
      logic [IDX_W-1:0] slot;
      slot = head_idx + IDX_W'(p);
      for (int e = 0; e < 2; e++) begin
        logic shadowed;
        shadowed = 1'b0;
        for (int q = 0; q < p; q++) begin
          logic [IDX_W-1:0] other;
          other = head_idx + IDX_W'(q);
          if (first[other*2+e] && dut.dwaddr_q[other*14+:14] == dut.dwaddr_q[slot*14+:14]) begin
            shadowed = 1'b1;
          end
        end
        need_ref[slot*2+e] = first[slot*2+e] && !shadowed;
      end
    end
    for (int p = 0; p < WINDOW; p++) begin
      logic [IDX_W-1:0] slot;
      slot = head_idx + IDX_W'(p);
      for (int e = 0; e < 2; e++) begin
        int older;
        older = 0;
        for (int q = 0; q < p; q++) begin
          logic [IDX_W-1:0] other;
          other = head_idx + IDX_W'(q);
          if (need_ref[other*2+e] && dut.dwaddr_q[other*14+:2] == dut.dwaddr_q[slot*14+:2]) begin
            older++;
          end
        end
        owner_ref[slot*2+e] = need_ref[slot*2+e] && older < 2;
      end
    end
  end

  // ---------------------------------------------------------------- merge hand-over
  // A store that merges at commit hands the fill it holds to its target,
  // which covers the same word, when the target holds none there.
  logic [1:0]       hand_q;
  logic [1:0]       hand_reg_q;
  logic [IDX_W-1:0] hand_to_q;
  logic [IDX_W-1:0] hand_from_q;
  logic             merged_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      hand_q   <= 2'b00;
      merged_q <= 1'b0;
    end else begin
      merged_q    <= dut.merge;
      hand_to_q   <= dut.last_idx_q;
      hand_from_q <= dut.cmt_idx;
      for (int e = 0; e < 2; e++) begin
        logic from_holds;
        logic to_holds;
        from_holds = (dut.fdone_q[dut.cmt_idx*2+e] || dut.fill_gnt[dut.cmt_idx*2+e]) &&
                     dut.own_now[dut.cmt_idx*2+e];
        to_holds   = (dut.fdone_q[dut.last_idx_q*2+e] || dut.fill_gnt[dut.last_idx_q*2+e]) &&
                     dut.own_now[dut.last_idx_q*2+e];
        hand_q[e]     <= dut.merge && from_holds && !to_holds;
        hand_reg_q[e] <= dut.freg_now[dut.cmt_idx*2+e];
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_hand
    always_comb begin
      if (rst_ni) begin
        a_hand_over:  assert (!hand_q[e] ||
                              (dut.fdone_q[hand_to_q*2+e] && dut.freg_q[hand_to_q*2+e] == hand_reg_q[e]));
        a_hand_clear: assert (!merged_q || !dut.fdone_q[hand_from_q*2+e]);
      end
    end
  end

  // ---------------------------------------------------------------- registers holding a fill
  // Release index {pair, half, register} is the bank and the hart register
  // there.
  logic [15:0] fill_held;

  always_comb begin
    fill_held = '0;
    for (int i = 0; i < DEPTH * 2; i++) begin
      if (dut.fdone_q[i] && dut.fown_q[i]) begin
        fill_held[{dut.dwaddr_q[(i/2)*14+:2], 1'(i % 2), dut.freg_q[i]}] = 1'b1;
      end
    end
  end

  // A FILL of the head, of a candidate or a MERGE of the second uses the
  // register that the half owns, so the register always holds its own row.
  // A candidate asks with a register held since the cycle before, or with
  // one taken now that holds no fill at its bank.
  for (genvar e = 0; e < 2; e++) begin : g_lane_reg
    always_comb begin
      if (rst_ni) begin
        if (st_valid_is[e] && !st_fill_is[e] &&
            (st_kind_is == KIND_AMO || (st_kind_is == KIND_STORE && st_wmask_is[e*4+:4] != 4'hf))) begin
          a_head_owns: assert (dut.own_now[head_idx*2+e] && st_freg_is[e] == dut.freg_now[head_idx*2+e]);
        end
        if (st_fill_is[e]) begin
          a_head_holds: assert (dut.fdone_q[head_idx*2+e] && dut.own_now[head_idx*2+e] &&
                                st_freg_is[e] == dut.freg_q[head_idx*2+e]);
        end
        if (nx_valid_is[e] && nx_fill_is[e]) begin
          a_nx_holds:   assert (dut.fdone_q[second_idx*2+e] && dut.own_now[second_idx*2+e] &&
                                nx_freg_is[e] == dut.freg_q[second_idx*2+e]);
        end
      end
    end

    for (genvar c = 0; c < 4; c++) begin : g_cand
      logic [IDX_W-1:0] slot;
      assign slot = head_idx + IDX_W'(c + 1);

      always_comb begin
        if (rst_ni && pf_valid_is[c*2+e]) begin
          a_cand_owns: assert (dut.own_now[slot*2+e] && !dut.fdone_q[slot*2+e] &&
                               pf_freg_is[c*2+e] == dut.freg_now[slot*2+e] &&
                               pf_dwaddr_is[c*14+:14] == dut.dwaddr_q[slot*14+:14]);
          a_cand_kept: assert (!dut.fown_q[slot*2+e] || dut.freg_now[slot*2+e] == dut.freg_q[slot*2+e]);
          a_cand_take: assert (dut.fown_q[slot*2+e] ||
                               !fill_held[{dut.dwaddr_q[slot*14+:2], 1'(e), dut.freg_now[slot*2+e]}]);
        end
      end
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

  always_ff @(posedge clk) begin
    if (!rst_ni) fwait_q <= 2'b00;
    else         fwait_q <= fwait_now;
  end

  always_comb begin
    if (rst_ni) begin
      a_rel_held:   assert ((st_frel_is & ~fill_held) == 16'h0000);
      a_fwait_once: assert ((fwait_q & st_wait_q & fwait_now) == 2'b00);
      a_wo_reg:     assert ((st_ripe_is & (st_wo_freg_is ^ st_freg_is)) == 2'b00);
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_release
    always_comb begin
      if (rst_ni) begin
        if (st_valid_is[e] && head_needs[e] && !st_fill_is[e] && !st_fwait_is[e]) begin
          a_rel_fill:  assert (!st_frel_is[{st_dwaddr_is[1:0], 1'(e), st_freg_is[e]}]);
        end
        if (st_valid_is[e] && st_fill_is[e]) begin
          a_rel_write: assert (!st_frel_is[{st_dwaddr_is[1:0], 1'(e), st_freg_is[e]}]);
        end
        if (nx_valid_is[e] && nx_fill_is[e]) begin
          a_rel_nx:    assert (!st_frel_is[{nx_dwaddr_is[1:0], 1'(e), nx_freg_is[e]}]);
        end
      end
    end

    for (genvar c = 0; c < 4; c++) begin : g_cand
      always_comb begin
        if (rst_ni && pf_valid_is[c*2+e]) begin
          a_rel_cand: assert (!st_frel_is[{pf_dwaddr_is[c*14+:2], 1'(e), pf_freg_is[c*2+e]}]);
        end
      end
    end
  end

  for (genvar i = 0; i < DEPTH * 2; i++) begin : g_own
    localparam int S = i / 2;
    localparam int E = i % 2;

    always_comb begin
      if (rst_ni) begin
        // the two oldest halves that need a register at a bank hold one
        a_own_oldest: assert (dut.own_now[i] == owner_ref[i]);

        // a holder keeps its register, and a fill belongs to an unwritten half
        a_own_kept:   assert (!(dut.fdone_q[i] && dut.own_now[i]) || dut.freg_now[i] == dut.freg_q[i]);
        a_fill_live:  assert (!dut.fdone_q[i] ||
                              (dut.valid_q[S] && !dut.empty_q[S] && !dut.done_q[i] && dut.fown_q[i]));
      end
    end

    for (genvar k = i + 2; k < DEPTH * 2; k += 2) begin : g_pair
      localparam int T = k / 2;

      // no register is owned or held by two slots at one bank
      always_comb begin
        if (rst_ni) begin
          a_own_unique: assert (!(dut.own_now[i] && dut.own_now[k] &&
                                  dut.dwaddr_q[S*14+:2] == dut.dwaddr_q[T*14+:2] &&
                                  dut.freg_now[i] == dut.freg_now[k]));
          a_own_held:   assert (!(dut.fown_q[i] && dut.fown_q[k] &&
                                  dut.dwaddr_q[S*14+:2] == dut.dwaddr_q[T*14+:2] &&
                                  dut.freg_q[i] == dut.freg_q[k]));
        end
      end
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
                                dut.chk_q[i] == slot_pass_q[i] &&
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

  // ---------------------------------------------------------------- offer registers
  // The offers and lane copies hold the head slot and the slot after it.
  // Data is compared under the mask only, because store bytes carry no
  // reset. The request copies are compared in full.
  logic [IDX_W-1:0] after_head;
  logic [63:0]      head_bits;
  logic [63:0]      after_bits;

  always_comb begin
    after_head = head_idx + IDX_W'(1);
    for (int k = 0; k < 8; k++) begin
      head_bits[k*8+:8]  = {8{dut.mask_q[head_idx*8+k]}};
      after_bits[k*8+:8] = {8{dut.mask_q[after_head*8+k]}};
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_offer_head: assert (((st_wdata_is ^ dut.data_q[head_idx*64+:64]) & head_bits) == 64'h0 &&
                            st_wmask_is == dut.mask_q[head_idx*8+:8] &&
                            st_dwaddr_is == dut.dwaddr_q[head_idx*14+:14] &&
                            st_kind_is == dut.kind_q[head_idx*2+:2] &&
                            dut.wo_head_func_q == dut.func_q[head_idx*4+:4]);
      h_offer_next: assert (((nx_wdata_is ^ dut.data_q[after_head*64+:64]) & after_bits) == 64'h0 &&
                            nx_wmask_is == dut.mask_q[after_head*8+:8] &&
                            nx_dwaddr_is == dut.dwaddr_q[after_head*14+:14]);
      h_copy_head:  assert (dut.lane_head_done_q == dut.done_q[head_idx*2+:2] &&
                            dut.lane_head_live_q == (dut.valid_q[head_idx] && dut.committed_q[head_idx] &&
                                                     !dut.dead_q[head_idx]) &&
                            dut.lane_head_empty_q == dut.empty_q[head_idx] &&
                            dut.lane_head_dv_q == dut.dv_q[head_idx] &&
                            dut.lane_head_fdone_q == dut.fdone_q[head_idx*2+:2] &&
                            dut.lane_head_fripe_q == dut.fripe_q[head_idx*2+:2] &&
                            dut.lane_head_fown_q == dut.fown_q[head_idx*2+:2] &&
                            dut.lane_head_slot_q == DEPTH'(1) << head_idx);
      h_copy_next:  assert (dut.lane_next_done_q == dut.done_q[after_head*2+:2] &&
                            dut.lane_next_ok_q == (dut.valid_q[after_head] && dut.committed_q[after_head] &&
                                                   !dut.dead_q[after_head] && !dut.empty_q[after_head] &&
                                                   dut.dv_q[after_head] &&
                                                   dut.kind_q[after_head*2+:2] == KIND_STORE) &&
                            dut.lane_next_fdone_q == dut.fdone_q[after_head*2+:2] &&
                            dut.lane_next_fripe_q == dut.fripe_q[after_head*2+:2]);
    end
  end

`ifndef CRW_FORMAL_BYTES
  // ---------------------------------------------------------------- lane helpers
  // The records match the slots they name. The merge target is the youngest
  // committed slot with bytes, so a slot with bytes behind it keeps its mask.
  // A slot has only its empty halves done, and the head also the half granted
  // while the other waits or written as a second. A fill is held only by a
  // half inside the window.
  logic [IDX_W-1:0] lane_pos  [0:DEPTH-1];
  logic [IDX_W-1:0] last_pos;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      lane_pos[i] = IDX_W'(i) - head_idx;
    end
    last_pos = dut.last_idx_q - head_idx;
  end

  always_comb begin
    if (rst_ni) begin
      h_head:  assert (!head_act_q ||
                       (waiting[head_idx] && !dut.empty_q[head_idx] && !dut.dead_q[head_idx] &&
                        dut.dwaddr_q[head_idx*14+:14] == head_addr_q &&
                        dut.kind_q[head_idx*2+:2] == head_kind_q &&
                        (head_mask_q & ~dut.mask_q[head_idx*8+:8]) == 8'h00 &&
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
                        st_done_q != 2'b11 && pair_done_q == 2'b00 &&
                        dut.done_q[head_idx*2+:2] == st_done_q &&
                        (st_done_q & bare[head_idx]) == 2'b00));
      h_paired: assert (pair_done_q == 2'b00 ||
                        (waiting[head_idx] && dut.kind_q[head_idx*2+:2] == KIND_STORE &&
                         pair_done_q != 2'b11 && dut.done_q[head_idx*2+:2] == pair_done_q &&
                         (pair_done_q & bare[head_idx]) == 2'b00));
      h_last:  assert (dut.last_valid_q ? waiting[dut.last_idx_q] && !dut.empty_q[dut.last_idx_q]
                                        : waiting == '0);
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
                           dut.done_q[i*2+:2] == (IDX_W'(i) == head_idx
                                                  ? bare[i] | st_done_q | pair_done_q
                                                  : bare[i])));
        h_fresh:  assert (!live[i] || waiting[i] || !dut.empty_q[i]);
        h_data:   assert (!waiting[i] || dut.dv_q[i]);
        h_pair:   assert (!live[i] || !live[Next] || Next == int'(tail_q[IDX_W-1:0]) ||
                          slot_tag_q[i] != slot_tag_q[Next] || slot_cmt_q[i] ||
                          slot_dv_q[i] == slot_dv_q[Next]);
        h_single: assert (!live[i] || dut.kind_q[i*2+:2] == KIND_STORE ||
                          dut.mask_q[i*8+:8] == 8'h0f || dut.mask_q[i*8+:8] == 8'hf0);
        h_alive:  assert (!live[i] || !(slot_cmt_q[i] && slot_dead_q[i]));
        h_held:   assert ((dut.fdone_q[i*2+:2] == 2'b00 || in_window[i]) &&
                          (dut.fripe_q[i*2+:2] & ~dut.fdone_q[i*2+:2]) == 2'b00 &&
                          (dut.fown_q[i*2+:2] == 2'b00 || live[i]));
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
      c_amo_back:    cover (atom_phase_q && st_valid_is != 2'b00 && lane_idle_q);
      c_pair:        cover (nx_gnt_is != 2'b00 && pair_done_q == 2'b00 && !dut.second_leaves);
      c_cand_both:   cover (pf_valid_is[1:0] != 2'b00 && pf_valid_is[7:6] != 2'b00);
      c_two_regs:    cover (dut.fdone_q != '0 && (st_fill_is & st_freg_is) != 2'b00);
      c_hand_over:   cover (hand_q != 2'b00);
      c_fwait:       cover (fwait_now != 2'b00);
      c_release:     cover (st_frel_is != 16'h0000);
    end
  end
`endif

`ifdef CRW_FORMAL_BYTES
  always_comb begin
    if (rst_ni) begin
      c_byte_full:   cover (st_full && wrapped_q && queue_count_q >= PTR_W'(2));
      c_byte_merged: cover (ev_hit[0] && ev_pop[0] >= PTR_W'(2));
      c_byte_pair:   cover (ev_hit[0] && ev_hit[1] && ev_ok[1]);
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
