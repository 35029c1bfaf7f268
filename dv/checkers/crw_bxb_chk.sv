// ============================================================================
// crw_bxb_chk.sv : Bound assertions for the crossbar
// ============================================================================

module crw_bxb_chk #(
    parameter int PF = 4
) (
    input logic         clk,
    input logic         rst_ni,
    input logic [3:0]   ld_valid,
    input logic [59:0]  ld_waddr,
    input logic [3:0]   ld_gnt,
    input logic [3:0]   ld_rvalid,
    input logic [3:0]   ld_rue,
    input logic [3:0]   st_valid,
    input logic [27:0]  st_dwaddr,
    input logic [15:0]  st_wmask,
    input logic [3:0]   st_kind,
    input logic [1:0]   st_full,
    input logic [3:0]   st_fill,
    input logic [3:0]   st_ripe,
    input logic [3:0]   st_freg,
    input logic [3:0]   st_wo_freg,
    input logic [3:0]   st_fwait,
    input logic [3:0]   st_fgnt,
    input logic [3:0]   nx_valid,
    input logic [27:0]  nx_dwaddr,
    input logic [15:0]  nx_wmask,
    input logic [3:0]   nx_fill,
    input logic [3:0]   nx_freg,
    input logic [3:0]   nx_gnt,
    input logic [4*PF-1:0]          pf_valid,
    input logic [28*PF-1:0]         pf_dwaddr,
    input logic [4*PF-1:0]          pf_freg,
    input logic [4*PF-1:0]          pf_gnt,
    input logic [3:0]   st_gnt,
    input logic [1:0]   st_held,
    input logic [1:0]   st_rvalid,
    input logic [1:0]   st_rue,
    input logic [1:0]   dma_valid,
    input logic         dma_we,
    input logic [13:0]  dma_dwaddr,
    input logic [7:0]   dma_wstrb,
    input logic [1:0]   dma_gnt,
    input logic [1:0]   dma_poison,
    input logic [1:0]   dma_rvalid,
    input logic [1:0]   dma_rue,
    input logic [1:0]   sc_ok,
    input logic [1:0]   guard_valid,
    input logic [27:0]  guard_dwaddr,
    input logic [1:0]   lr_gnt,
    input logic [1:0]   sc_gnt,
    input logic [1:0]   lr_ue,
    input logic [2:0]   wr_valid,
    input logic [2:0]   wr_gnt,
    input logic [1:0]   wr2_gnt,
    input logic [27:0]  wr2_dwaddr,
    input logic         init_busy,
    input logic [1:0]   inj_armed,
    input logic [1:0]   inj_used,
    input logic [7:0]   bank_req,
    input logic [23:0]  bank_op,
    input logic [15:0]  bank_lane,
    input logic [15:0]  bank_agent,
    input logic [95:0]  bank_row,
    input logic [7:0]   bank_inj,
    input logic [7:0]   bank_rue,
    input logic [23:0]  bank_freg,
    input logic [39:0]  bank_wsel,
    input logic [7:0]   bank_hold,
    input logic [39:0]  bank_frel,
    input logic [39:0]  bank_fill_ue,
    input logic [1:0]   rr_ptr_q [0:7],
    input logic [1:0]   dma_fill_q,
    input logic [1:0]   dma_ripe_q
);

  `include "crw_chk_reset.svh"


  localparam logic [1:0] KIND_STORE = 2'd0;
  localparam logic [1:0] KIND_LR    = 2'd1;
  localparam logic [1:0] KIND_SC    = 2'd2;
  localparam logic [1:0] KIND_AMO   = 2'd3;

  localparam logic [2:0] OP_READ    = 3'd0;
  localparam logic [2:0] OP_FILL    = 3'd1;
  localparam logic [2:0] OP_WRITE   = 3'd2;
  localparam logic [2:0] OP_MERGE   = 3'd3;
  localparam logic [2:0] OP_AMO     = 3'd4;

  default clocking cb @(posedge clk);
  endclocking

  // The reset is sampled here only to disable the assertions.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------- writing halves
  // Half i = lane*2 + parity, lanes 0 and 1 the harts and 2 the DMA port. The
  // store buffers report the fill phase of each head half. The DMA half is
  // pending from its FILL grant to its writing grant, and requests again from
  // the second cycle after the FILL.
  logic [1:0]  held;
  logic        dma_held;
  logic [2:0]  bop            [0:7];
  logic [4:0]  wsel           [0:7];
  logic [2:0]  freg           [0:7];
  logic [5:0]  half_valid;
  logic [5:0]  half_partial;
  logic [2:0]  half_bank      [0:5];
  logic [5:0]  half_fill;
  logic [5:0]  half_write;
  logic [5:0]  half_offer;
  logic [5:0]  half_failed_sc;
  logic [1:0]  pending_q;
  logic [1:0]  pending_age_q  [0:1];
  logic [2:0]  pending_bank_q [0:1];
  logic [11:0] pending_row_q  [0:1];

  // Candidate c of hart h is the store-buffer entry c + 1 places behind the
  // head, half j = (h*PF + c)*2 + parity. A FILL of a hart lane goes to the
  // head half at that bank when it is offered for its fill, else to the
  // oldest candidate half that asks for one there.
  localparam int CH = 4 * PF;

  logic [2:0]    cand_bank   [0:CH-1];
  logic [CH-1:0] cand_fill;
  logic [1:0]    cand_fill_at[0:7];
  logic [7:0]    fill_lost;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      bop[b]  = bank_op[b*3+:3];
      wsel[b] = bank_wsel[b*5+:5];
      freg[b] = bank_freg[b*3+:3];
    end

    for (int j = 0; j < CH; j++) begin
      cand_bank[j] = {pf_dwaddr[(j/2)*14+:2], 1'(j % 2)};
    end

    for (int h = 0; h < 2; h++) begin
      held[h] = st_kind[h*2+:2] != KIND_LR && guard_valid[1-h] &&
                guard_dwaddr[(1-h)*14+:14] == st_dwaddr[h*14+:14];
    end
    dma_held = dma_we && ((guard_valid[0] && guard_dwaddr[13:0] == dma_dwaddr) ||
                          (guard_valid[1] && guard_dwaddr[27:14] == dma_dwaddr));

    for (int i = 0; i < 6; i++) begin
      int l;
      int e;
      l = i / 2;
      e = i % 2;
      if (l < 2) begin
        half_valid[i]     = st_valid[i] && !held[l];
        half_bank[i]      = {st_dwaddr[l*14+:2], 1'(e)};
        half_partial[i]   = st_kind[l*2+:2] == KIND_AMO ||
                            (st_kind[l*2+:2] == KIND_STORE && st_wmask[l*8+e*4+:4] != 4'hf);
        half_write[i]     = st_gnt[i];
        half_failed_sc[i] = st_kind[l*2+:2] == KIND_SC && !sc_ok[l];
        half_offer[i]     = half_valid[i] && (st_fill[i] ? st_ripe[i] : !(half_partial[i] && st_fwait[i]));
      end else begin
        half_valid[i]     = dma_valid[e] && !dma_held;
        half_bank[i]      = {dma_dwaddr[1:0], 1'(e)};
        half_partial[i]   = dma_we && dma_wstrb[e*4+:4] != 4'hf;
        half_write[i]     = dma_gnt[e];
        half_failed_sc[i] = 1'b0;
        half_offer[i]     = half_valid[i] && (!pending_q[e] || pending_age_q[e] >= 2'd2);
      end
    end

    // owner of each FILL
    half_fill = 6'b0;
    cand_fill = '0;
    fill_lost = 8'h00;
    for (int b = 0; b < 8; b++) begin
      logic [1:0] l;
      int i;
      logic taken;
      l = bank_lane[b*2+:2];
      i = int'(l) * 2 + b % 2;
      cand_fill_at[b] = 2'b00;
      if (bank_req[b] && bop[b] == OP_FILL) begin
        taken = 1'b0;
        if (l == 2'd2) begin
          taken = half_bank[i] == 3'(b);
          half_fill[i] = taken;
        end else if (l < 2'd2) begin
          if (half_valid[i] && half_bank[i] == 3'(b) && half_partial[i] && !st_fill[i] && !st_fwait[i]) begin
            half_fill[i] = 1'b1;
            taken = 1'b1;
          end
          for (int c = 0; c < PF; c++) begin
            int j;
            j = (int'(l) * PF + c) * 2 + b % 2;
            if (!taken && pf_valid[j] && cand_bank[j] == 3'(b)) begin
              cand_fill[j] = 1'b1;
              cand_fill_at[b][l] = 1'b1;
              taken = 1'b1;
            end
          end
        end
        fill_lost[b] = !taken;
      end
    end
  end

  // ---------------------------------------------------------------- requests and grants by bank
  // offer[b][a]: agent a has a request at bank b that is not held.
  // grant[b][a]: agent a was granted at bank b, FILL included.
  logic [2:0] offer      [0:7];
  logic [2:0] grant      [0:7];
  logic [1:0] load_offer [0:7];
  logic [1:0] load_grant [0:7];
  logic [1:0] store_offer[0:7];
  logic [1:0] store_grant[0:7];
  logic [7:0] failed_sc;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      offer[b]       = 3'b000;
      grant[b]       = 3'b000;
      load_offer[b]  = 2'b00;
      load_grant[b]  = 2'b00;
      store_offer[b] = 2'b00;
      store_grant[b] = 2'b00;
      failed_sc[b]   = 1'b0;
      for (int h = 0; h < 2; h++) begin
        for (int w = 0; w < 2; w++) begin
          if (ld_valid[h*2+w] && ld_waddr[(h*2+w)*15+:3] == 3'(b)) begin
            load_offer[b][h] = 1'b1;
          end
          if (ld_gnt[h*2+w] && ld_waddr[(h*2+w)*15+:3] == 3'(b)) begin
            load_grant[b][h] = 1'b1;
          end
        end
      end
      for (int i = 0; i < 6; i++) begin
        if (half_bank[i] == 3'(b)) begin
          if (half_offer[i]) begin
            offer[b][i/2] = 1'b1;
            if (i < 4) store_offer[b][i/2] = 1'b1;
          end
          if (half_fill[i] || half_write[i]) begin
            grant[b][i/2] = 1'b1;
            if (i < 4) store_grant[b][i/2] = 1'b1;
          end
          if (half_write[i] && half_failed_sc[i]) begin
            failed_sc[b] = 1'b1;
          end
        end
      end
      for (int h = 0; h < 2; h++) begin
        offer[b][h] = offer[b][h] || load_offer[b][h];
        grant[b][h] = grant[b][h] || load_grant[b][h] || cand_fill_at[b][h];
      end
    end
  end

  // ---------------------------------------------------------------- candidate requests
  // A candidate asks for a FILL at its bank while its store buffer gives it
  // one of the lane's registers there. Its request is the lowest of its hart.
  logic [1:0] cand_offer [0:7];
  logic [2:0] agent_offer[0:7];

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      cand_offer[b] = 2'b00;
    end
    for (int j = 0; j < CH; j++) begin
      if (pf_valid[j] && !init_busy) cand_offer[cand_bank[j]][j/(2*PF)] = 1'b1;
    end
    for (int b = 0; b < 8; b++) begin
      agent_offer[b] = offer[b] | {1'b0, cand_offer[b]};
    end
  end

  // ---------------------------------------------------------------- second entries
  // nx_ready[b][h]: hart h offers a half of its second entry at bank b, that
  // half is not guarded against, and no agent has another request there.
  // nx_at[b][h]: that half is written in this cycle.
  logic [1:0] nx_ready   [0:7];
  logic [1:0] nx_at      [0:7];
  logic [1:0] head_ends;
  logic [1:0] nx_guarded;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      head_ends[h]  = st_kind[h*2+:2] == KIND_STORE && st_valid[h*2+:2] != 2'b00
                      && (st_gnt[h*2+:2] & st_valid[h*2+:2]) == st_valid[h*2+:2];
      nx_guarded[h] = guard_valid[1-h] && guard_dwaddr[(1-h)*14+:14] == nx_dwaddr[h*14+:14];
    end
    for (int b = 0; b < 8; b++) begin
      for (int h = 0; h < 2; h++) begin
        nx_ready[b][h] = nx_valid[h*2+b%2] && nx_dwaddr[h*14+:2] == 2'(b / 2) && !nx_guarded[h] && !held[h]
                         && !init_busy && agent_offer[b] == 3'b000;
        nx_at[b][h]    = nx_gnt[h*2+b%2] && nx_dwaddr[h*14+:2] == 2'(b / 2);
      end
    end
  end

  // ---------------------------------------------------------------- lane rules
  a_ld_gnt_valid:  assert property ((ld_gnt & ~ld_valid) == 4'b0000);
  a_st_gnt_valid:  assert property ((st_gnt & ~st_valid) == 4'b0000);
  a_dma_gnt_valid: assert property ((dma_gnt & ~dma_valid) == 2'b00);
  a_dma_held:      assert property (dma_held |-> dma_gnt == 2'b00);
  a_wr_gnt_valid:  assert property ((wr_gnt & ~wr_valid) == 3'b000);

  // ---------------------------------------------------------------- reset
  // Nothing is offered or granted while the units behind the lanes are in reset.
  a_reset_quiet: assert property (@(posedge clk) disable iff (!reset_seen)
      reset_seen && rst_ni === 1'b0
      |-> ld_valid == 4'b0000 && st_valid == 4'b0000 && dma_valid == 2'b00
       && ld_gnt == 4'b0000 && st_gnt == 4'b0000 && dma_gnt == 2'b00 && bank_req == 8'h00);

  // ---------------------------------------------------------------- initialization
  a_init_quiet: assert property (
      init_busy |-> ld_gnt == 4'b0000 && st_gnt == 4'b0000 && dma_gnt == 2'b00
                 && bank_req == 8'h00);

  generate
    for (genvar h = 0; h < 2; h++) begin : g_hart
      a_st_held:   assert property (st_held[h] |-> st_gnt[h*2+:2] == 2'b00);
      a_lr_gnt:    assert property (lr_gnt[h] == (|st_gnt[h*2+:2] && st_kind[h*2+:2] == KIND_LR));
      a_sc_gnt:    assert property (sc_gnt[h] == (|st_gnt[h*2+:2] && st_kind[h*2+:2] == KIND_SC));
      a_sc_failed: assert property (sc_gnt[h] && !sc_ok[h] |-> !wr_gnt[h]);

      for (genvar w = 0; w < 2; w++) begin : g_word
        a_ld_return: assert property (ld_gnt[h*2+w] |-> ##2 ld_rvalid[h*2+w]);
        a_ld_cause:  assert property (ld_rvalid[h*2+w] |-> $past(ld_gnt[h*2+w], 2));
        a_ld_rue:    assert property (
            ld_rvalid[h*2+w] |-> ld_rue[h*2+w] == bank_rue[$past(ld_waddr[(h*2+w)*15+:3], 2)]);
        a_ld_rue_valid: assert property (ld_rue[h*2+w] |-> ld_rvalid[h*2+w]);
      end

      a_st_return: assert property (
          |st_gnt[h*2+:2] && st_kind[h*2+:2] inside {KIND_LR, KIND_AMO} |-> ##2 st_rvalid[h]);
      a_st_cause:  assert property (
          st_rvalid[h] |-> $past(|st_gnt[h*2+:2] && st_kind[h*2+:2] inside {KIND_LR, KIND_AMO}, 2));
      a_st_rue:    assert property (
          st_rvalid[h] |-> st_rue[h] == bank_rue[{$past(st_dwaddr[h*14+:2], 2),
                                                  $past(st_gnt[h*2+1], 2)}]);
      a_st_rue_valid: assert property (st_rue[h] |-> st_rvalid[h]);
      a_lr_ue:     assert property (
          lr_ue[h] == (st_rvalid[h] && st_rue[h] && $past(st_kind[h*2+:2], 2) == KIND_LR));

      // ---------------------------------------------------------------- injection
      a_inj_armed: assert property (inj_used[h] |-> inj_armed[h]);
      a_inj_route: assert property (
          inj_used[h] == |(bank_inj & {bank_lane[14+:2] == 2'(h), bank_lane[12+:2] == 2'(h),
                                       bank_lane[10+:2] == 2'(h), bank_lane[8+:2] == 2'(h),
                                       bank_lane[6+:2] == 2'(h), bank_lane[4+:2] == 2'(h),
                                       bank_lane[2+:2] == 2'(h), bank_lane[0+:2] == 2'(h)}));
    end

    for (genvar e = 0; e < 2; e++) begin : g_half
      a_dma_return: assert property (dma_gnt[e] && !dma_we |-> ##2 dma_rvalid[e]);
      a_dma_cause:  assert property (dma_rvalid[e] |-> $past(dma_gnt[e] && !dma_we, 2));
      a_dma_rue:    assert property (
          dma_rvalid[e] |-> dma_rue[e] == bank_rue[{$past(dma_dwaddr[1:0], 2), 1'(e)}]);
      a_dma_rue_valid: assert property (dma_rue[e] |-> dma_rvalid[e]);
      a_dma_poison: assert property (
          dma_poison[e] == (dma_gnt[e] && dma_we && bop[half_bank[4+e]] == OP_MERGE &&
                            bank_fill_ue[half_bank[4+e]*5+4] && dma_wstrb[e*4+:4] != 4'hf));
    end
  endgenerate

  // ---------------------------------------------------------------- phase tracking
  // Counters per bank and agent, per half and per hart and bank, each
  // saturating at 3.
  logic [1:0] grants_to_others [0:7][0:2];
  logic [1:0] half_others      [0:5];
  logic [1:0] half_own_loads   [0:5];
  logic [1:0] own_drains       [0:7][0:1];

  // Round-robin pointer expected after each cycle: past the agent granted,
  // or unchanged without a grant.
  logic       rr_granted [0:7];
  logic [1:0] rr_next    [0:7];
  logic [1:0] rr_last    [0:7];

  function automatic logic [1:0] count_up(input logic [1:0] count);
    return count == 2'd3 ? count : count + 2'd1;
  endfunction

  // Fill registers of every bank: the row of the last FILL into each and the
  // cycles since, emptied by the MERGE or AMO that uses it.
  logic       reg_valid_q [0:7][0:4];
  logic       reg_fill    [0:7][0:4];
  logic [1:0] reg_age_q   [0:7][0:4];
  logic [11:0] reg_row_q  [0:7][0:4];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < 8; b++) begin
        for (int a = 0; a < 3; a++) begin
          grants_to_others[b][a] <= 2'd0;
        end
        for (int h = 0; h < 2; h++) begin
          own_drains[b][h] <= 2'd0;
        end
        for (int r = 0; r < 5; r++) begin
          reg_valid_q[b][r] <= 1'b0;
          reg_age_q[b][r]   <= 2'd0;
          reg_row_q[b][r]   <= 12'd0;
        end
        rr_granted[b] <= 1'b0;
        rr_next[b]    <= 2'd0;
        rr_last[b]    <= 2'd0;
      end
      for (int e = 0; e < 2; e++) begin
        pending_q[e]      <= 1'b0;
        pending_age_q[e]  <= 2'd0;
        pending_bank_q[e] <= 3'd0;
        pending_row_q[e]  <= 12'd0;
      end
      for (int i = 0; i < 6; i++) begin
        half_others[i]    <= 2'd0;
        half_own_loads[i] <= 2'd0;
      end
    end else begin
      for (int b = 0; b < 8; b++) begin
        rr_granted[b] <= grant[b] != 3'b000;
        rr_next[b]    <= grant[b][2] ? 2'd0 : grant[b][1] ? 2'd2 : 2'd1;
        rr_last[b]    <= rr_ptr_q[b];
        for (int a = 0; a < 3; a++) begin
          if (!agent_offer[b][a] || grant[b][a]) begin
            grants_to_others[b][a] <= 2'd0;
          end else if (grant[b] != 3'b000) begin
            grants_to_others[b][a] <= count_up(grants_to_others[b][a]);
          end
        end
        for (int h = 0; h < 2; h++) begin
          if (!load_offer[b][h] || load_grant[b][h]) begin
            own_drains[b][h] <= 2'd0;
          end else if (store_grant[b][h]) begin
            own_drains[b][h] <= count_up(own_drains[b][h]);
          end
        end
        for (int r = 0; r < 5; r++) begin
          if (reg_fill[b][r]) begin
            reg_valid_q[b][r] <= 1'b1;
            reg_age_q[b][r]   <= 2'd1;
            reg_row_q[b][r]   <= bank_row[b*12+:12];
          end else if ((bank_req[b] && bop[b] inside {OP_MERGE, OP_AMO} && freg[b] == 3'(r))
                       || bank_frel[b*5+r]) begin
            reg_valid_q[b][r] <= 1'b0;
          end else if (reg_age_q[b][r] != 2'd3) begin
            reg_age_q[b][r]   <= reg_age_q[b][r] + 2'd1;
          end
        end
      end
      for (int e = 0; e < 2; e++) begin
        if (half_fill[4+e]) begin
          pending_q[e]      <= 1'b1;
          pending_age_q[e]  <= 2'd1;
          pending_bank_q[e] <= half_bank[4+e];
          pending_row_q[e]  <= bank_row[half_bank[4+e]*12+:12];
        end else if (half_write[4+e]) begin
          pending_q[e]      <= 1'b0;
          pending_age_q[e]  <= 2'd0;
        end else if (pending_q[e] && pending_age_q[e] != 2'd3) begin
          pending_age_q[e]  <= pending_age_q[e] + 2'd1;
        end
      end
      for (int i = 0; i < 6; i++) begin
        logic [2:0] b;
        b = half_bank[i];
        if (!half_offer[i] || half_fill[i] || half_write[i] || grant[b][i/2]) begin
          half_others[i] <= 2'd0;
        end else if (grant[b] != 3'b000) begin
          half_others[i] <= count_up(half_others[i]);
        end
        if (i >= 4 || !half_offer[i] || half_fill[i] || half_write[i]) begin
          half_own_loads[i] <= 2'd0;
        end else if (load_grant[b][i/2]) begin
          half_own_loads[i] <= count_up(half_own_loads[i]);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      for (int r = 0; r < 5; r++) begin
        reg_fill[b][r] = bank_req[b] && bop[b] == OP_FILL && freg[b] == 3'(r);
      end
    end
  end

  // ---------------------------------------------------------------- two phases of a half
  generate
    for (genvar b = 0; b < 8; b++) begin : g_reg
      // A FILL goes into a register that no holder keeps with a fill, and a
      // release names a register that its hart holds with a FILL granted,
      // never in the cycle of a FILL into it. The DMA lane keeps its register.
      a_fill_into_free: assert property (
          bank_req[b] && bop[b] == OP_FILL && freg[b] < 3'd5 |-> !reg_valid_q[b][freg[b]]);
      a_frel_dma:       assert property (!bank_frel[b*5+4]);

      for (genvar r = 0; r < 4; r++) begin : g_release
        a_frel_held:    assert property (bank_frel[b*5+r] |-> reg_valid_q[b][r]);
        a_frel_no_fill: assert property (bank_frel[b*5+r] |-> !reg_fill[b][r]);
        c_frel:         cover property (bank_frel[b*5+r]);
      end

      // A MERGE or AMO writes over a register that holds its own row, loaded
      // by a FILL two or more cycles before.
      a_merge_own_row: assert property (
          bank_req[b] && bop[b] inside {OP_MERGE, OP_AMO}
          |-> freg[b] < 3'd5 && reg_valid_q[b][freg[b]] && reg_age_q[b][freg[b]] >= 2'd2
           && reg_row_q[b][freg[b]] == bank_row[b*12+:12]);

      // The register belongs to the lane that uses it.
      a_freg_lane: assert property (
          bank_req[b] && bop[b] inside {OP_FILL, OP_MERGE, OP_AMO}
          |-> (bank_lane[b*2+:2] == 2'd2) ? freg[b] == 3'd4
                                          : freg[b][2:1] == bank_lane[b*2+:2][1:0]);
    end

    for (genvar i = 0; i < 6; i++) begin : g_phase
      localparam int L = i / 2;

      // A partial half or an AMO is written over its fill.
      a_write_after_fill: assert property (
          half_write[i] && half_partial[i] && !half_failed_sc[i]
          |-> bank_req[half_bank[i]] && bop[half_bank[i]] inside {OP_MERGE, OP_AMO});
      a_whole_one_grant:  assert property (
          half_write[i] && !half_failed_sc[i] && !(i < 4 ? st_fill[i] : pending_q[i-4])
          |-> bank_req[half_bank[i]] && bank_lane[half_bank[i]*2+:2] == 2'(L)
           && bop[half_bank[i]] inside {OP_READ, OP_WRITE});

      // A FILL is never reported on the lane.
      a_fill_not_lane:    assert property (half_fill[i] |-> !half_write[i]);

      if (i < 4) begin : g_store
        // The head's fill register is the one the store buffer names.
        a_head_freg: assert property (
            (half_fill[i] || half_write[i]) && bank_req[half_bank[i]]
            && bop[half_bank[i]] inside {OP_FILL, OP_MERGE, OP_AMO}
            |-> freg[half_bank[i]] == {2'(L), st_freg[i]});
        a_fill_reported: assert property (half_fill[i] == st_fgnt[i]);
        // The write offer merges over the register of the grant, and a
        // half told to wait is given no FILL.
        a_wo_freg:       assert property (
            half_write[i] && bank_req[half_bank[i]] && bop[half_bank[i]] inside {OP_MERGE, OP_AMO}
            |-> st_wo_freg[i] == st_freg[i]);
        a_fwait_no_fill: assert property (st_fwait[i] |-> !st_fgnt[i]);
      end else begin : g_dma
        a_pending_stable: assert property (
            pending_q[i-4] |-> dma_dwaddr == $past(dma_dwaddr) && dma_we);
        a_dma_phase: assert property (
            dma_fill_q[i-4] == pending_q[i-4]
            && dma_ripe_q[i-4] == (pending_q[i-4] && pending_age_q[i-4] >= 2'd2));
      end

      // Each phase is granted within two grants to other agents after its
      // request or the last grant of its own agent, and a drain half lets at
      // most one own load pass in each phase.
      a_half_fair:     assert property (half_others[i] <= 2'd2);
      a_give_way_once: assert property (half_own_loads[i] <= 2'd1);

      c_fill_write:    cover property (half_fill[i] ##2 half_write[i]);
    end
  endgenerate

  // ---------------------------------------------------------------- fill-ahead
  generate
    for (genvar b = 0; b < 8; b++) begin : g_fill_bank
      // Every FILL belongs to the head half or a candidate half at its bank.
      a_fill_explained: assert property (!fill_lost[b]);

      for (genvar h = 0; h < 2; h++) begin : g_hart
        // A candidate takes no turn from a load or the head of its hart.
        a_cand_fill_free: assert property (
            cand_fill_at[b][h] |-> !load_offer[b][h] && !store_offer[b][h]);

        c_cand_fill:      cover property (cand_fill_at[b][h]);
      end
    end

    for (genvar j = 0; j < CH; j++) begin : g_cand
      // The grant goes to the oldest candidate asking at the bank, and to
      // the register its store buffer named.
      a_cand_fill_gnt:   assert property (pf_gnt[j] == cand_fill[j]);
      a_cand_fill_freg:  assert property (
          cand_fill[j] |-> freg[cand_bank[j]] == {2'(j / (2 * PF)), pf_freg[j]}
                        && bank_row[cand_bank[j]*12+:12] == pf_dwaddr[(j/2)*14+2+:12]);
    end
  endgenerate

  // ---------------------------------------------------------------- second entries
  generate
    for (genvar b = 0; b < 8; b++) begin : g_second
      // Every bank makes at most one macro access per cycle, and a second
      // half is written only with the last half of its head and at a bank
      // with no other request.
      a_one_access:   assert property ($countones({grant[b], nx_at[b]}) <= 1);
      a_hold:         assert property (bank_hold[b] == (nx_ready[b] != 2'b00));
      a_wsel_onehot:  assert property ($onehot0(wsel[b]));

      for (genvar h = 0; h < 2; h++) begin : g_hart
        a_nx_offered:  assert property (nx_at[b][h] |-> nx_ready[b][h]);
        a_nx_head:     assert property (nx_at[b][h] |-> head_ends[h]);
        a_nx_pick:     assert property (
            nx_at[b][h] && nx_ready[b][1-h] |-> (h == 1) == (rr_ptr_q[b] == 2'd1));
        // No pair chance is lost: an offered and picked second is written
        // whenever its head ends.
        a_nx_taken:    assert property (
            nx_ready[b][h] && (!nx_ready[b][1-h] || (h == 1) == (rr_ptr_q[b] == 2'd1))
            && head_ends[h] |-> nx_at[b][h]);
        a_nx_bank:     assert property (
            nx_at[b][h]
            |-> bank_req[b] && bank_lane[b*2+:2] == 2'(h) && bank_agent[b*2+:2] == 2'(h)
             && bank_row[b*12+:12] == nx_dwaddr[h*14+2+:12]
             && bop[b] == (nx_fill[h*2+b%2] ? OP_MERGE : OP_WRITE)
             && freg[b] == {2'(h), nx_freg[h*2+b%2]}
             && wsel[b] == 5'(1 << (2 * h + 1)) && !bank_inj[b]);
        a_nx_partial:  assert property (
            nx_at[b][h] && nx_wmask[h*8+(b%2)*4+:4] != 4'hf |-> nx_fill[h*2+b%2]);
        a_head_wsel:   assert property (
            bank_req[b] && bank_lane[b*2+:2] == 2'(h) && !nx_at[b][h]
            && bop[b] inside {OP_WRITE, OP_MERGE, OP_AMO} |-> wsel[b] == 5'(1 << (2 * h)));

        c_both_seconds:     cover property (nx_ready[b] == 2'b11);
        c_both_one_written: cover property (nx_ready[b] == 2'b11 && nx_at[b] != 2'b00);
        c_second_busy_bank: cover property (
            nx_valid[h*2+b%2] && nx_dwaddr[h*14+:2] == 2'(b / 2) && head_ends[h]
            && agent_offer[b] != 3'b000);
      end
    end

    for (genvar h = 0; h < 2; h++) begin : g_second_hart
      a_nx_gnt_valid: assert property ((nx_gnt[h*2+:2] & ~nx_valid[h*2+:2]) == 2'b00);
      a_nx_guard:     assert property (|nx_gnt[h*2+:2] |-> !nx_guarded[h]);
      a_wr2:          assert property (
          wr2_gnt[h] == |nx_gnt[h*2+:2] && wr2_dwaddr[h*14+:14] == nx_dwaddr[h*14+:14]);
      c_pair_written: cover property (|nx_gnt[h*2+:2]);
      c_pair_split:   cover property (nx_gnt[h*2+:2] == 2'b11);
    end
  endgenerate

  // ---------------------------------------------------------------- bank rules
  logic [2:0] access [0:7];

  always_comb begin
    for (int b = 0; b < 8; b++) access[b] = grant[b] | {1'b0, nx_at[b]};
  end

  generate
    for (genvar b = 0; b < 8; b++) begin : g_bank
      a_one_grant:  assert property ($countones(grant[b]) <= 1);
      a_req_grant:  assert property (bank_req[b] |-> grant[b] != 3'b000 || nx_at[b] != 2'b00);
      a_grant_req:  assert property (grant[b] != 3'b000 && !failed_sc[b] |-> bank_req[b]);
      a_agent:      assert property (
          bank_req[b] |-> bank_lane[b*2+:2] == bank_agent[b*2+:2]
                       && access[b][bank_agent[b*2+:2]]);
      a_load_read:  assert property (
          bank_req[b] && (load_grant[b] != 2'b00) |-> bop[b] == OP_READ);
      a_op_legal:   assert property (bank_req[b] |-> bop[b] <= OP_AMO);
      a_inj_write:  assert property (
          bank_inj[b] |-> bank_req[b] && bank_lane[b*2+:2] != 2'd2
                       && bop[b] inside {OP_WRITE, OP_MERGE, OP_AMO}
                       && inj_armed[bank_lane[b*2]]
                       && !(bank_fill_ue[b*5+bank_freg[b*3+:3]] &&
                            (bop[b] == OP_AMO || (bop[b] == OP_MERGE &&
                             st_wmask[bank_lane[b*2]*8+(b%2)*4+:4] != 4'hf))));
      a_rr_legal:   assert property (rr_ptr_q[b] <= 2'd2);
      a_rr_moves:   assert property (rr_granted[b] |-> rr_ptr_q[b] == rr_next[b]);
      a_rr_keeps:   assert property (!rr_granted[b] |-> rr_ptr_q[b] == rr_last[b]);

      // Work-conserving: a bank with an offer grants, except during initialization.
      a_no_idle:    assert property (agent_offer[b] != 3'b000 && !init_busy |-> grant[b] != 3'b000);

      for (genvar a = 0; a < 3; a++) begin : g_agent
        a_fair: assert property (grants_to_others[b][a] <= 2'd2);
      end

      for (genvar h = 0; h < 2; h++) begin : g_own
        // A drain half takes at most one turn ahead of its own hart's load
        // in any one wait of that load.
        a_own_drain_once: assert property (own_drains[b][h] <= 2'd1);

        // A load passes its own offered drain half only when the half has
        // not given way in this phase and the buffer is not full, or when a
        // drain half already had its turn in this load's wait.
        a_load_first:     assert property (
            store_offer[b][h] && load_grant[b][h]
            |-> own_drains[b][h] == 2'd1
             || (!st_full[h] && half_own_loads[h*2+b%2] == 2'd0));

        c_give_way:       cover property (store_offer[b][h] && load_grant[b][h]);
        c_own_turn:       cover property (
            store_offer[b][h] && load_grant[b][h] && st_full[h] && own_drains[b][h] == 2'd1);
      end

      c_three_way:  cover property (offer[b] == 3'b111);
      c_init_offer: cover property (init_busy && offer[b] != 3'b000);
    end
  endgenerate

  // ---------------------------------------------------------------- injection order
  // The flip goes to the first writing grant of the hart that writes a fresh
  // codeword, the even half when both qualify in one cycle.
  logic [3:0] inj_fresh;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      logic [2:0] b;
      b = half_bank[i];
      inj_fresh[i] = st_gnt[i] && bank_req[b] && bop[b] != OP_READ &&
                     !(bank_fill_ue[b*5+bank_freg[b*3+:3]] &&
                       (bop[b] == OP_AMO || (bop[b] == OP_MERGE && st_wmask[i*4+:4] != 4'hf)));
    end
  end

  generate
    for (genvar h = 0; h < 2; h++) begin : g_inj
      a_inj_taken: assert property (inj_armed[h] && |inj_fresh[h*2+:2] |-> inj_used[h]);
      a_inj_even:  assert property (
          inj_armed[h] && inj_fresh[h*2] |-> bank_inj[half_bank[h*2]]
                                           && !(inj_fresh[h*2+1] && bank_inj[half_bank[h*2+1]]));
      c_inj:       cover property (inj_used[h]);
      c_lr_ue:     cover property (lr_ue[h]);
    end
  endgenerate

  c_held_store: cover property (|st_held && |st_valid);
  c_held_dma:   cover property (dma_held && |dma_valid);
  c_poison:     cover property (|dma_poison);

  // ---------------------------------------------------------------- stored words
  // The word at the granted row of each bank, classed as the bank's decoder
  // will class it, through the simulation model of the RAM.
  localparam logic [6:0][31:0] CHECK_MASK = {
      32'hFFFC_0000, 32'hF803_FE00, 32'h8783_81F8, 32'h4460_71C7,
      32'h225A_4D36, 32'h1135_2AAD, 32'h088C_965B};

  function automatic logic [1:0] class_of(input logic [38:0] cw);
    logic [6:0] s;
    logic       ce;
    for (int j = 0; j < 7; j++) s[j] = ^(cw[31:0] & CHECK_MASK[j]) ^ cw[32+j];
    ce = $countones(s) == 1 || ($countones(s) == 3 && !(s inside {7'h07, 7'h38, 7'h49}));
    return {s != 7'd0 && !ce, ce};
  endfunction

  logic [38:0] stored       [0:7];
  logic [1:0]  stored_class [0:7];

  assign stored[0] = crw_top.g_bank[0].u_bank.u_ram.mem_q[bank_row[0*12+:12]];
  assign stored[1] = crw_top.g_bank[1].u_bank.u_ram.mem_q[bank_row[1*12+:12]];
  assign stored[2] = crw_top.g_bank[2].u_bank.u_ram.mem_q[bank_row[2*12+:12]];
  assign stored[3] = crw_top.g_bank[3].u_bank.u_ram.mem_q[bank_row[3*12+:12]];
  assign stored[4] = crw_top.g_bank[4].u_bank.u_ram.mem_q[bank_row[4*12+:12]];
  assign stored[5] = crw_top.g_bank[5].u_bank.u_ram.mem_q[bank_row[5*12+:12]];
  assign stored[6] = crw_top.g_bank[6].u_bank.u_ram.mem_q[bank_row[6*12+:12]];
  assign stored[7] = crw_top.g_bank[7].u_bank.u_ram.mem_q[bank_row[7*12+:12]];

  always_comb begin
    for (int b = 0; b < 8; b++) stored_class[b] = class_of(stored[b]);
  end

  // CE found by the last FILL of each fill register at each bank
  logic [4:0] fill_ce_q [0:7];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < 8; b++) fill_ce_q[b] <= 5'b00000;
    end else begin
      for (int b = 0; b < 8; b++) begin
        if (bank_req[b] && bop[b] == OP_FILL && freg[b] < 3'd5) begin
          fill_ce_q[b][freg[b]] <= stored_class[b][0];
        end
      end
    end
  end

  // ---------------------------------------------------------------- errors by operation
  // Writing grants by lane half, with the state of the word they write.
  logic [5:0] over_ce;
  logic [5:0] over_ue;
  logic [5:0] fill_ce;
  logic [5:0] fill_ue;
  logic [5:0] whole_write;
  logic [5:0] merge_write;
  logic [5:0] amo_write;

  always_comb begin
    for (int i = 0; i < 6; i++) begin
      logic [2:0] b;
      logic [1:0] l;
      b = half_bank[i];
      l = 2'(i / 2);
      over_ce[i]     = stored_class[b][0];
      over_ue[i]     = stored_class[b][1];
      fill_ce[i]     = fill_ce_q[b][freg[b]];
      fill_ue[i]     = bank_fill_ue[b*5+bank_freg[b*3+:3]];
      whole_write[i] = half_write[i] && bank_req[b] && bop[b] == OP_WRITE;
      merge_write[i] = half_write[i] && bank_req[b] && bop[b] == OP_MERGE && half_partial[i];
      amo_write[i]   = half_write[i] && bank_req[b] && bop[b] == OP_AMO;
    end
  end

  generate
    for (genvar h = 0; h < 2; h++) begin : g_hart_err
      for (genvar e = 0; e < 2; e++) begin : g_word
        localparam int I = h * 2 + e;
        wire store = st_kind[h*2+:2] == KIND_STORE;
        wire sc    = st_kind[h*2+:2] == KIND_SC;

        c_whole_store_over_ce: cover property (whole_write[I] && store && over_ce[I]);
        c_whole_store_over_ue: cover property (whole_write[I] && store && over_ue[I]);
        c_sc_over_ce:          cover property (whole_write[I] && sc && over_ce[I]);
        c_sc_over_ue:          cover property (whole_write[I] && sc && over_ue[I]);
        c_partial_store_ce:    cover property (merge_write[I] && store && fill_ce[I] && !fill_ue[I]);
        c_partial_store_ue:    cover property (merge_write[I] && store && fill_ue[I]);
        c_amo_ce:              cover property (amo_write[I] && fill_ce[I] && !fill_ue[I]);
      end
    end

    for (genvar e = 0; e < 2; e++) begin : g_dma_err
      c_dma_read_ce:          cover property (dma_gnt[e] && !dma_we && over_ce[4+e]);
      c_dma_whole_over_ce:    cover property (whole_write[4+e] && over_ce[4+e]);
      c_dma_whole_over_ue:    cover property (whole_write[4+e] && over_ue[4+e]);
      c_dma_partial_write_ce: cover property (merge_write[4+e] && fill_ce[4+e] && !fill_ue[4+e]);
    end
  endgenerate

  // ---------------------------------------------------------------- grants meeting writes
  // write_offer[b][a]: agent a offers a write at bank b (an LR does not write).
  logic [2:0] write_offer [0:7];
  logic [2:0] fill_to     [0:7];
  logic [2:0] write_to    [0:7];

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      write_offer[b] = 3'b000;
      fill_to[b]     = 3'b000;
      write_to[b]    = 3'b000;
      for (int i = 0; i < 6; i++) begin
        if (half_offer[i] && half_bank[i] == 3'(b) &&
            (i < 4 ? st_kind[(i/2)*2+:2] != KIND_LR : dma_we)) begin
          write_offer[b][i/2] = 1'b1;
        end
      end
      if (bank_req[b] && bank_lane[b*2+:2] < 2'd3) begin
        fill_to[b][bank_lane[b*2+:2]]  = bop[b] == OP_FILL;
        write_to[b][bank_lane[b*2+:2]] = bop[b] inside {OP_WRITE, OP_MERGE, OP_AMO};
      end
    end
  end

  generate
    for (genvar b = 0; b < 8; b++) begin : g_meet
      for (genvar h = 0; h < 2; h++) begin : g_hart
        c_hart_fill_vs_hart:  cover property (fill_to[b][h] && write_offer[b][1-h]);
        c_hart_fill_vs_dma:   cover property (fill_to[b][h] && write_offer[b][2]);
        c_hart_write_vs_hart: cover property (write_to[b][h] && write_offer[b][1-h]);
        c_hart_write_vs_dma:  cover property (write_to[b][h] && write_offer[b][2]);
      end

      c_dma_fill_vs_hart:  cover property (fill_to[b][2] && write_offer[b][1:0] != 2'b00);
      c_dma_write_vs_hart: cover property (write_to[b][2] && write_offer[b][1:0] != 2'b00);
    end
  endgenerate

endmodule

bind crw_bxb crw_bxb_chk #(
    .PF(CRW_PF_DEPTH)
) u_bxb_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .ld_valid    (ld_valid),
    .ld_waddr    (ld_waddr),
    .ld_gnt      (ld_gnt),
    .ld_rvalid   (ld_rvalid),
    .ld_rue      (ld_rue),
    .st_valid    (st_valid),
    .st_dwaddr   (st_dwaddr),
    .st_wmask    (st_wmask),
    .st_kind     (st_kind),
    .st_full     (st_full),
    .st_gnt      (st_gnt),
    .st_held     (st_held),
    .st_rvalid   (st_rvalid),
    .st_rue      (st_rue),
    .dma_valid   (dma_valid),
    .dma_we      (dma_we),
    .dma_dwaddr  (dma_dwaddr),
    .dma_wstrb   (dma_wstrb),
    .dma_gnt     (dma_gnt),
    .dma_poison  (dma_poison),
    .dma_rvalid  (dma_rvalid),
    .dma_rue     (dma_rue),
    .sc_ok       (sc_ok),
    .guard_valid (guard_valid),
    .guard_dwaddr(guard_dwaddr),
    .lr_gnt      (lr_gnt),
    .sc_gnt      (sc_gnt),
    .lr_ue       (lr_ue),
    .wr_valid    (wr_valid),
    .wr_gnt      (wr_gnt),
    .init_busy   (init_busy),
    .inj_armed   (inj_armed),
    .inj_used    (inj_used),
    .bank_req    (bank_req),
    .bank_op     (bank_op),
    .bank_lane   (bank_lane),
    .bank_agent  (bank_agent),
    .bank_row    (bank_row),
    .bank_inj    (bank_inj),
    .bank_rue    (bank_rue),
    .bank_freg   (bank_freg),
    .bank_wsel   (bank_wsel),
    .bank_hold   (bank_hold),
    .bank_frel   (bank_frel),
    .bank_fill_ue(bank_fill_ue),
    .st_fill     (st_fill),
    .st_ripe     (st_ripe),
    .st_freg     (st_freg),
    .st_wo_freg  (st_wo_freg),
    .st_fwait    (st_fwait),
    .st_fgnt     (st_fgnt),
    .nx_valid    (nx_valid),
    .nx_dwaddr   (nx_dwaddr),
    .nx_wmask    (nx_wmask),
    .nx_fill     (nx_fill),
    .nx_freg     (nx_freg),
    .nx_gnt      (nx_gnt),
    .pf_valid    (pf_valid),
    .pf_dwaddr   (pf_dwaddr),
    .pf_freg     (pf_freg),
    .pf_gnt      (pf_gnt),
    .wr2_gnt     (wr2_gnt),
    .wr2_dwaddr  (wr2_dwaddr),
    .rr_ptr_q    (rr_ptr_q),
    .dma_fill_q  (dma_fill_q),
    .dma_ripe_q  (dma_ripe_q)
);
