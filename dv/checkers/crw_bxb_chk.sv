// ============================================================================
// crw_bxb_chk.sv : Bound assertions for the crossbar
// ============================================================================

module crw_bxb_chk #(
    parameter int PF = 2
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
    input logic [4*PF-1:0]          pf_valid,
    input logic [28*PF-1:0]         pf_dwaddr,
    input logic [16*PF-1:0]         pf_wmask,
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
    input logic [39:0]  bank_fill_ue,
    input logic [1:0]   rr_ptr_q [0:7],
    input logic [5:0]   fill_done_q,
    input logic [5:0]   fill_ripe_q,
    input logic [4*PF-1:0]          pf_done_q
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
  // Half i = lane*2 + parity, lanes 0 and 1 the harts and 2 the DMA port. A
  // half is pending from its FILL grant to its writing grant, and requests
  // again from the second cycle after the FILL.
  logic [1:0]  held;
  logic        dma_held;
  logic [2:0]  bop            [0:7];
  logic [5:0]  half_valid;
  logic [5:0]  half_partial;
  logic [2:0]  half_bank      [0:5];
  logic [5:0]  half_fill;
  logic [5:0]  half_write;
  logic [5:0]  half_offer;
  logic [5:0]  half_failed_sc;
  logic [5:0]  pending_q;
  logic [1:0]  pending_age_q  [0:5];
  logic [2:0]  pending_bank_q [0:5];
  logic [11:0] pending_row_q  [0:5];
  logic [13:0] pending_dw_q   [0:3];

  // Candidate c of hart h is the store-buffer entry c + 1 places behind the
  // head, half j = (h*PF + c)*2 + parity. A FILL of a hart lane goes to the
  // head half at that bank when it is offered for its fill, else to the
  // oldest candidate half there that still needs one.
  localparam int CH = 4 * PF;

  logic [CH-1:0] cand_partial;
  logic [2:0]    cand_bank   [0:CH-1];
  logic [13:0]   cand_dw     [0:CH-1];
  logic [CH-1:0] cand_fill;
  logic [1:0]    cand_fill_at[0:7];
  logic [7:0]    fill_lost;
  logic [CH-1:0] cpend_q;
  logic [1:0]    cage_q      [0:CH-1];
  logic [2:0]    cbank_q     [0:CH-1];
  logic [11:0]   crow_q      [0:CH-1];
  logic [13:0]   cdw_q       [0:CH-1];

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      bop[b] = bank_op[b*3+:3];
    end

    for (int j = 0; j < CH; j++) begin
      int c;
      c = j / 2;
      cand_dw[j]      = pf_dwaddr[c*14+:14];
      cand_bank[j]    = {cand_dw[j][1:0], 1'(j % 2)};
      cand_partial[j] = pf_wmask[c*8+(j%2)*4+:4] != 4'hf;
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
      end else begin
        half_valid[i]     = dma_valid[e] && !dma_held;
        half_bank[i]      = {dma_dwaddr[1:0], 1'(e)};
        half_partial[i]   = dma_we && dma_wstrb[e*4+:4] != 4'hf;
        half_write[i]     = dma_gnt[e];
        half_failed_sc[i] = 1'b0;
      end
      half_offer[i] = half_valid[i] && (!pending_q[i] || pending_age_q[i] >= 2'd2);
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
          if (half_valid[i] && half_bank[i] == 3'(b) && half_partial[i] && !pending_q[i]) begin
            half_fill[i] = 1'b1;
            taken = 1'b1;
          end
          for (int c = 0; c < PF; c++) begin
            int j;
            j = (int'(l) * PF + c) * 2 + b % 2;
            if (!taken && pf_valid[j] && cand_bank[j] == 3'(b) && cand_partial[j] && !cpend_q[j]) begin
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
  // A candidate half may request a FILL when its hart presents its head, no
  // load or head half of the hart requests that bank, and no older entry has
  // an unwritten half there that needs or holds the lane's fill register.
  logic [CH-1:0] cand_claim;
  logic [CH-1:0] cand_eligible;
  logic [1:0]    cand_offer [0:7];
  logic [2:0]    agent_offer[0:7];
  logic [1:0]    head_leaves;
  logic [1:0]    holders    [0:7][0:1];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      head_leaves[h] = |st_gnt[h*2+:2] && (st_gnt[h*2+:2] & st_valid[h*2+:2]) == st_valid[h*2+:2];
    end

    for (int j = 0; j < CH; j++) begin
      cand_claim[j] = pf_valid[j] && (cand_partial[j] || cpend_q[j]);
    end

    for (int b = 0; b < 8; b++) begin
      cand_offer[b] = 2'b00;
    end
    for (int j = 0; j < CH; j++) begin
      int h;
      int c;
      int i;
      logic [2:0] b;
      logic free;
      h = j / (2 * PF);
      c = (j / 2) % PF;
      i = h * 2 + j % 2;
      b = cand_bank[j];
      free = !(st_valid[i] && half_bank[i] == b && half_partial[i])
          && !(pending_q[i] && pending_bank_q[i] == b);
      for (int k = 0; k < c; k++) begin
        int o;
        o = (h * PF + k) * 2 + j % 2;
        free = free && !(cand_claim[o] && cand_bank[o] == b);
      end
      cand_eligible[j] = pf_valid[j] && cand_partial[j] && !cpend_q[j] && free
                      && |st_valid[h*2+:2] && !init_busy
                      && !load_offer[b][h] && !store_offer[b][h];
      if (cand_eligible[j]) cand_offer[b][h] = 1'b1;
    end

    for (int b = 0; b < 8; b++) begin
      agent_offer[b] = offer[b] | {1'b0, cand_offer[b]};
      for (int h = 0; h < 2; h++) begin
        int i;
        i = h * 2 + b % 2;
        holders[b][h] = 2'(pending_q[i] && pending_bank_q[i] == 3'(b));
        for (int c = 0; c < PF; c++) begin
          int j;
          j = (h * PF + c) * 2 + b % 2;
          holders[b][h] = holders[b][h] + 2'(cpend_q[j] && cbank_q[j] == 3'(b));
        end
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

  // Candidate phases after this cycle before the shift. When the head
  // leaves, its successor takes those of candidate 0 and every candidate
  // those of the next one, the last starting empty.
  logic [CH-1:0] cn_pend;
  logic [1:0]    cn_age [0:CH-1];
  logic [2:0]    cn_bank[0:CH-1];
  logic [11:0]   cn_row [0:CH-1];
  logic [13:0]   cn_dw  [0:CH-1];
  logic [CH-1:0] shift_pend;

  always_comb begin
    for (int j = 0; j < CH; j++) begin
      if (cand_fill[j]) begin
        cn_pend[j] = 1'b1;
        cn_age[j]  = 2'd1;
        cn_bank[j] = cand_bank[j];
        cn_row[j]  = bank_row[cand_bank[j]*12+:12];
        cn_dw[j]   = cand_dw[j];
      end else begin
        cn_pend[j] = cpend_q[j] && pf_valid[j];
        cn_age[j]  = cn_pend[j] ? count_up(cage_q[j]) : 2'd0;
        cn_bank[j] = cbank_q[j];
        cn_row[j]  = crow_q[j];
        cn_dw[j]   = cdw_q[j];
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < 2 * PF; k++) begin
        int j;
        j = h * 2 * PF + k;
        shift_pend[j] = head_leaves[h] ? (k + 2 < 2 * PF ? cn_pend[j+2] : 1'b0) : cn_pend[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < CH; j++) begin
        cpend_q[j] <= 1'b0;
        cage_q[j]  <= 2'd0;
        cbank_q[j] <= 3'd0;
        crow_q[j]  <= 12'd0;
        cdw_q[j]   <= 14'd0;
      end
      for (int i = 0; i < 4; i++) begin
        pending_dw_q[i] <= 14'd0;
      end
      for (int b = 0; b < 8; b++) begin
        for (int a = 0; a < 3; a++) begin
          grants_to_others[b][a] <= 2'd0;
        end
        for (int h = 0; h < 2; h++) begin
          own_drains[b][h] <= 2'd0;
        end
        rr_granted[b] <= 1'b0;
        rr_next[b]    <= 2'd0;
        rr_last[b]    <= 2'd0;
      end
      for (int i = 0; i < 6; i++) begin
        pending_q[i]      <= 1'b0;
        pending_age_q[i]  <= 2'd0;
        pending_bank_q[i] <= 3'd0;
        pending_row_q[i]  <= 12'd0;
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
      end

      for (int j = 0; j < CH; j++) begin
        int h;
        int k;
        h = j / (2 * PF);
        k = j % (2 * PF);
        cpend_q[j] <= shift_pend[j];
        if (head_leaves[h] && k + 2 < 2 * PF) begin
          cage_q[j]  <= cn_age[j+2];
          cbank_q[j] <= cn_bank[j+2];
          crow_q[j]  <= cn_row[j+2];
          cdw_q[j]   <= cn_dw[j+2];
        end else if (!head_leaves[h]) begin
          cage_q[j]  <= cn_age[j];
          cbank_q[j] <= cn_bank[j];
          crow_q[j]  <= cn_row[j];
          cdw_q[j]   <= cn_dw[j];
        end
      end

      for (int i = 0; i < 6; i++) begin
        logic [2:0] b;
        int j;
        b = half_bank[i];
        j = (i / 2) * 2 * PF + i % 2;
        if (i < 4 && head_leaves[i/2]) begin
          pending_q[i]      <= cn_pend[j];
          pending_age_q[i]  <= cn_age[j];
          pending_bank_q[i] <= cn_bank[j];
          pending_row_q[i]  <= cn_row[j];
          pending_dw_q[i]   <= cn_dw[j];
        end else if (half_fill[i]) begin
          pending_q[i]      <= 1'b1;
          pending_age_q[i]  <= 2'd1;
          pending_bank_q[i] <= b;
          pending_row_q[i]  <= bank_row[b*12+:12];
          if (i < 4) pending_dw_q[i] <= st_dwaddr[(i/2)*14+:14];
        end else if (half_write[i]) begin
          pending_q[i]      <= 1'b0;
          pending_age_q[i]  <= 2'd0;
        end else if (pending_q[i] && pending_age_q[i] != 2'd3) begin
          pending_age_q[i]  <= pending_age_q[i] + 2'd1;
        end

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

  // ---------------------------------------------------------------- two phases of a half
  generate
    for (genvar i = 0; i < 6; i++) begin : g_phase
      localparam int L = i / 2;

      // The writing grant of a partial half or AMO needs its FILL at the
      // same word two or more cycles before, and a FILL is made only once.
      a_write_after_fill: assert property (
          half_write[i] && half_partial[i] |-> pending_q[i] && pending_age_q[i] >= 2'd2);
      a_fill_spacing:     assert property (
          half_write[i] && pending_q[i] |-> pending_age_q[i] >= 2'd2
                                            && pending_bank_q[i] == half_bank[i]
                                            && pending_row_q[i] == bank_row[half_bank[i]*12+:12]);
      a_whole_one_grant:  assert property (
          half_write[i] && !pending_q[i] && !half_failed_sc[i]
          |-> bank_req[half_bank[i]] && bank_lane[half_bank[i]*2+:2] == 2'(L)
           && bop[half_bank[i]] inside {OP_READ, OP_WRITE});

      // A FILL is never reported on the lane.
      a_fill_not_lane:    assert property (half_fill[i] |-> !half_write[i]);

      // The lane keeps its half while a fill is pending.
      if (i < 4) begin : g_store
        a_pending_stable: assert property (pending_q[i] |-> st_dwaddr[L*14+:14] == pending_dw_q[i]);

        // The writing grant of a filled head half uses the fill of that same
        // entry, made while it was the head or a candidate.
        a_merge_own_fill: assert property (
            st_gnt[i] && bop[half_bank[i]] inside {OP_MERGE, OP_AMO}
            |-> pending_q[i] && pending_age_q[i] >= 2'd2
             && pending_dw_q[i] == st_dwaddr[L*14+:14]
             && pending_row_q[i] == bank_row[half_bank[i]*12+:12]);
      end else begin : g_dma
        a_pending_stable: assert property (
            pending_q[i] |-> dma_dwaddr == $past(dma_dwaddr) && dma_we);
      end

      // Each phase is granted within two grants to other agents after its
      // request or the last grant of its own agent, and a drain half lets at
      // most one own load pass in each phase.
      a_half_fair:     assert property (half_others[i] <= 2'd2);
      a_give_way_once: assert property (half_own_loads[i] <= 2'd1);

      c_fill_write:    cover property (half_fill[i] ##2 half_write[i]);
      c_fill_late:     cover property (half_fill[i] ##3 half_write[i] && pending_q[i]);
    end
  endgenerate

  // ---------------------------------------------------------------- fill-ahead
  logic [1:0] shift_head [0:1];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      shift_head[h] = {cn_pend[h*2*PF+1], cn_pend[h*2*PF]};
    end
  end

  // The crossbar's phases follow the model, which moves them one entry on
  // every departure of the head.
  a_phase_model: assert property (
      fill_done_q == pending_q && pf_done_q == cpend_q
      && fill_ripe_q[0] == (pending_q[0] && pending_age_q[0] >= 2'd2)
      && fill_ripe_q[1] == (pending_q[1] && pending_age_q[1] >= 2'd2)
      && fill_ripe_q[2] == (pending_q[2] && pending_age_q[2] >= 2'd2)
      && fill_ripe_q[3] == (pending_q[3] && pending_age_q[3] >= 2'd2));

  // The departure and the expected phases are registered here, so that the
  // check compares registers only and samples alike in both simulators.
  logic [1:0]    leave_q;
  logic [1:0]    shift_head_q [0:1];
  logic [CH-1:0] shift_pend_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_q         <= '0;
      shift_head_q[0] <= '0;
      shift_head_q[1] <= '0;
      shift_pend_q    <= '0;
    end else begin
      leave_q         <= head_leaves;
      shift_head_q[0] <= shift_head[0];
      shift_head_q[1] <= shift_head[1];
      shift_pend_q    <= shift_pend;
    end
  end

  generate
    for (genvar h = 0; h < 2; h++) begin : g_shift
      wire [1:0] shift_next = shift_head[h];
      wire [1:0] shift_prev = shift_head_q[h];

      a_phase_shift: assert property (
          leave_q[h] |-> fill_done_q[h*2+:2] == shift_prev
                      && pf_done_q[h*2*PF+:2*PF] == shift_pend_q[h*2*PF+:2*PF]);
      c_shift_filled: cover property (head_leaves[h] && shift_next != 2'b00);
    end

    for (genvar b = 0; b < 8; b++) begin : g_fill_bank
      // Every FILL belongs to the head half or a candidate half at its bank.
      a_fill_explained: assert property (!fill_lost[b]);

      for (genvar h = 0; h < 2; h++) begin : g_hart
        // A candidate takes no turn from a load or the head of its hart.
        a_cand_fill_free: assert property (
            cand_fill_at[b][h] |-> !load_offer[b][h] && !store_offer[b][h]);

        // One entry at a time holds the lane's fill register at a bank.
        a_one_holder:     assert property (holders[b][h] <= 2'd1);

        c_cand_fill:      cover property (cand_fill_at[b][h]);
      end
    end

    for (genvar j = 0; j < CH; j++) begin : g_cand
      // Only the oldest entry needing the register fills it, and only while
      // the head is presented.
      a_cand_fill_legal: assert property (cand_fill[j] |-> cand_eligible[j]);

      // A filled candidate stays on the list until it moves up.
      a_cand_stable:     assert property (cpend_q[j] |-> pf_valid[j] && cand_dw[j] == cdw_q[j]);
    end
  endgenerate

  // ---------------------------------------------------------------- bank rules
  generate
    for (genvar b = 0; b < 8; b++) begin : g_bank
      a_one_grant:  assert property ($countones(grant[b]) <= 1);
      a_req_grant:  assert property (bank_req[b] |-> grant[b] != 3'b000);
      a_grant_req:  assert property (grant[b] != 3'b000 && !failed_sc[b] |-> bank_req[b]);
      a_agent:      assert property (
          bank_req[b] |-> bank_lane[b*2+:2] == bank_agent[b*2+:2]
                       && grant[b][bank_agent[b*2+:2]]);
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

  // CE found by the last FILL of each lane at each bank
  logic [2:0] fill_ce_q [0:7];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < 8; b++) fill_ce_q[b] <= 3'b000;
    end else begin
      for (int b = 0; b < 8; b++) begin
        if (bank_req[b] && bop[b] == OP_FILL && bank_lane[b*2+:2] < 2'd3) begin
          fill_ce_q[b][bank_lane[b*2+:2]] <= stored_class[b][0];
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
      fill_ce[i]     = fill_ce_q[b][l];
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
    .bank_fill_ue(bank_fill_ue),
    .pf_valid    (pf_valid),
    .pf_dwaddr   (pf_dwaddr),
    .pf_wmask    (pf_wmask),
    .rr_ptr_q    (rr_ptr_q),
    .fill_done_q (fill_done_q),
    .fill_ripe_q (fill_ripe_q),
    .pf_done_q   (pf_done_q)
);
