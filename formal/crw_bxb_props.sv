// ============================================================================
// crw_bxb_props.sv : Proved crossbar properties for simulation
// ============================================================================

module crw_bxb_props (
    input logic         clk,
    input logic         rst_ni,
    input logic [3:0]   ld_valid,
    input logic [59:0]  ld_waddr,
    input logic [3:0]   ld_gnt,
    input logic [3:0]   ld_rvalid,
    input logic [3:0]   ld_rue,
    input logic [3:0]   st_valid,
    input logic [1:0]   st_atom,
    input logic [27:0]  st_dwaddr,
    input logic [15:0]  st_wmask,
    input logic [3:0]   st_kind,
    input logic [1:0]   st_full,
    input logic [3:0]   st_fill,
    input logic [3:0]   st_ripe,
    input logic [3:0]   st_freg,
    input logic [3:0]   st_fwait,
    input logic [31:0]  st_frel,
    input logic [3:0]   nx_valid,
    input logic [27:0]  nx_dwaddr,
    input logic [3:0]   nx_fill,
    input logic [3:0]   nx_freg,
    input logic [15:0]  pf_valid,
    input logic [111:0] pf_dwaddr,
    input logic [15:0]  pf_freg,
    input logic [3:0]   st_gnt,
    input logic [3:0]   st_fgnt,
    input logic [3:0]   nx_gnt,
    input logic [15:0]  pf_gnt,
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
    input logic [1:0]   lr_ue,
    input logic [2:0]   wr_valid,
    input logic [2:0]   wr_last,
    input logic [1:0]   wr2_gnt,
    input logic         init_busy,
    input logic [1:0]   inj_armed,
    input logic [1:0]   inj_used,
    input logic [7:0]   bank_req,
    input logic [23:0]  bank_op,
    input logic [15:0]  bank_lane,
    input logic [15:0]  bank_agent,
    input logic [95:0]  bank_row,
    input logic [23:0]  bank_freg,
    input logic [39:0]  bank_wsel,
    input logic [7:0]   bank_inj,
    input logic [7:0]   bank_hold,
    input logic [39:0]  bank_frel,
    input logic [7:0]   bank_rue,
    input logic [39:0]  bank_fill_ue,
    input logic [1:0]   dma_fill_q,
    input logic [1:0]   dma_ripe_q
);

  `include "crw_chk_reset.svh"

  localparam logic [1:0] KIND_STORE = 2'd0;
  localparam logic [1:0] KIND_LR    = 2'd1;
  localparam logic [1:0] KIND_SC    = 2'd2;
  localparam logic [1:0] KIND_AMO   = 2'd3;

  localparam logic [2:0] OP_READ  = 3'd0;
  localparam logic [2:0] OP_FILL  = 3'd1;
  localparam logic [2:0] OP_WRITE = 3'd2;
  localparam logic [2:0] OP_MERGE = 3'd3;
  localparam logic [2:0] OP_AMO   = 3'd4;

  localparam logic [1:0] AGENT_DMA = 2'd2;
  localparam logic [2:0] FREG_DMA  = 3'd4;

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  // The synchronized reset is unknown until the clock has run, so only a
  // released reset enables the assertions.
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Writing halves
  // ==========================================================================

  // Half i is word i%2 of lane i/2: lanes 0 and 1 the store lanes of the
  // harts, lane 2 the DMA port. Its bank is {pair, i%2}. The store buffer
  // keeps the fill phase and register of a hart half, the crossbar that of a
  // DMA half.
  logic [1:0] held;
  logic       dma_held;

  // Indices 6 and 7 are unused and held at zero, so that every 3-bit half
  // index reads a defined value.
  logic [7:0]  half_valid;
  logic [7:0]  half_held;
  logic [7:0]  half_write;
  logic [7:0]  half_amo;
  logic [7:0]  half_sc;
  logic [7:0]  half_fill;
  logic [7:0]  half_gnt;
  logic [7:0]  fill_of;
  logic [7:0]  ripe_of;
  logic [7:0]  wait_of;
  logic [2:0]  half_bank [0:7];
  logic [11:0] half_row  [0:7];
  logic [2:0]  half_freg [0:7];
  logic [7:0]  dphase_q;
  logic [7:0]  dripe_q;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      held[h] = st_kind[h*2+:2] != KIND_LR && guard_valid[1-h] &&
                guard_dwaddr[(1-h)*14+:14] == st_dwaddr[h*14+:14];
    end
    dma_held = dma_we && ((guard_valid[0] && guard_dwaddr[13:0] == dma_dwaddr) ||
                          (guard_valid[1] && guard_dwaddr[27:14] == dma_dwaddr));

    for (int i = 0; i < 8; i++) begin
      logic [3:0] mask;
      if (i >= 6) begin
        half_valid[i] = 1'b0;
        half_held[i]  = 1'b0;
        half_write[i] = 1'b0;
        half_amo[i]   = 1'b0;
        half_sc[i]    = 1'b0;
        half_gnt[i]   = 1'b0;
        fill_of[i]    = 1'b0;
        ripe_of[i]    = 1'b0;
        wait_of[i]    = 1'b0;
        half_bank[i]  = 3'd0;
        half_row[i]   = 12'd0;
        half_freg[i]  = 3'd0;
        mask          = 4'h0;
      end else if (i < 4) begin
        half_valid[i] = st_valid[i];
        half_held[i]  = held[i/2];
        half_write[i] = st_kind[(i/2)*2+:2] != KIND_LR;
        half_amo[i]   = st_kind[(i/2)*2+:2] == KIND_AMO;
        half_sc[i]    = st_kind[(i/2)*2+:2] == KIND_SC;
        half_gnt[i]   = st_gnt[i];
        fill_of[i]    = st_fill[i];
        ripe_of[i]    = st_ripe[i];
        wait_of[i]    = st_fwait[i];
        half_bank[i]  = {st_dwaddr[(i/2)*14+:2], 1'(i % 2)};
        half_row[i]   = st_dwaddr[(i/2)*14+2+:12];
        half_freg[i]  = {2'(i / 2), st_freg[i]};
        mask          = st_wmask[(i/2)*8+(i%2)*4+:4];
      end else begin
        half_valid[i] = dma_valid[i%2];
        half_held[i]  = dma_held;
        half_write[i] = dma_we;
        half_amo[i]   = 1'b0;
        half_sc[i]    = 1'b0;
        half_gnt[i]   = dma_gnt[i%2];
        fill_of[i]    = dphase_q[i];
        ripe_of[i]    = dripe_q[i];
        wait_of[i]    = 1'b0;
        half_bank[i]  = {dma_dwaddr[1:0], 1'(i % 2)};
        half_row[i]   = dma_dwaddr[13:2];
        half_freg[i]  = FREG_DMA;
        mask          = dma_wstrb[(i%2)*4+:4];
      end
      // the operation of the writing grant, from the kind and the bytes
      half_fill[i] = half_write[i] && (half_amo[i] || (!half_sc[i] && mask != 4'hf));
    end
  end

  // ---------------------------------------------------------------- bank request fields by bank
  logic [2:0]  op_at      [0:7];
  logic [1:0]  lane_at    [0:7];
  logic [1:0]  agent_at   [0:7];
  logic [11:0] row_at     [0:7];
  logic [2:0]  freg_at    [0:7];
  logic [4:0]  wsel_at    [0:7];
  logic [4:0]  fill_ue_at [0:7];

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      op_at[b]      = bank_op[b*3+:3];
      lane_at[b]    = bank_lane[b*2+:2];
      agent_at[b]   = bank_agent[b*2+:2];
      row_at[b]     = bank_row[b*12+:12];
      freg_at[b]    = bank_freg[b*3+:3];
      wsel_at[b]    = bank_wsel[b*5+:5];
      fill_ue_at[b] = bank_fill_ue[b*5+:5];
    end
  end

  // ---------------------------------------------------------------- offers of the writing halves
  logic [7:0] half_offer;
  logic [1:0] leave;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      half_offer[i] = half_valid[i] && !half_held[i] &&
                      (fill_of[i] ? ripe_of[i] : !(half_fill[i] && wait_of[i]));
    end
    // the head leaves when its remaining halves are all granted
    for (int h = 0; h < 2; h++) begin
      leave[h] = |st_gnt[h*2+:2] && (st_valid[h*2+:2] & ~st_gnt[h*2+:2]) == 2'b00;
    end
  end

  // ---------------------------------------------------------------- fill-ahead candidates
  // Candidate half j = (hart*4 + c)*2 + e is word e of the entry c + 1 places
  // behind the head. The store buffer shows only halves that own a fill
  // register at their bank and still need their fill.
  logic [2:0]  cand_bank [0:15];
  logic [11:0] cand_row  [0:15];

  always_comb begin
    for (int j = 0; j < 16; j++) begin
      cand_bank[j] = {pf_dwaddr[(j/2)*14+:2], 1'(j % 2)};
      cand_row[j]  = pf_dwaddr[(j/2)*14+2+:12];
    end
  end

  // ---------------------------------------------------------------- fill grants seen at the banks
  // A fill of a lane at a bank goes to the head or DMA half offered there,
  // else to the oldest candidate of the hart there.
  logic [7:0]  fill_at;
  logic [7:0]  half_fill_gnt;
  logic [15:0] cand_fill_gnt;
  logic [7:0]  fill_owned;
  logic [7:0]  cand_fill_at;
  logic [3:0]  cand_of [0:7];

  always_comb begin
    half_fill_gnt = '0;
    cand_fill_gnt = '0;
    for (int b = 0; b < 8; b++) begin
      logic [1:0] lane;
      int         i;
      lane            = bank_lane[b*2+:2];
      i               = lane * 2 + b % 2;
      fill_at[b]      = bank_req[b] && bank_op[b*3+:3] == OP_FILL;
      fill_owned[b]   = 1'b0;
      cand_fill_at[b] = 1'b0;
      cand_of[b]      = 4'(b % 2);
      if (fill_at[b] && lane <= 2'd2) begin
        if (half_offer[i] && half_fill[i] && !fill_of[i] && half_bank[i] == 3'(b)) begin
          half_fill_gnt[i] = 1'b1;
          fill_owned[b]    = 1'b1;
        end else if (lane < 2'd2) begin
          for (int c = 3; c >= 0; c--) begin
            int j;
            j = (lane * 4 + c) * 2 + b % 2;
            if (pf_valid[j] && cand_bank[j] == 3'(b)) begin
              cand_of[b]      = 4'(j);
              cand_fill_at[b] = 1'b1;
            end
          end
          cand_fill_gnt[cand_of[b]] = cand_fill_at[b];
          fill_owned[b]             = cand_fill_at[b];
        end
      end
    end
  end

  // ---------------------------------------------------------------- DMA phase
  // A DMA half is in its write phase from the cycle after its fill grant,
  // and ripe from the cycle after that, up to its writing grant.
  logic [11:0] fill_row_q  [0:7];
  logic [1:0]  fill_pair_q [0:7];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dphase_q <= '0;
      dripe_q  <= '0;
    end else begin
      dphase_q <= ((dphase_q | half_fill_gnt) & ~half_gnt) & 8'h30;
      dripe_q  <= (dphase_q & ~half_gnt) & 8'h30;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 4; i < 6; i++) begin
      if (half_fill_gnt[i]) begin
        fill_row_q[i]  <= half_row[i];
        fill_pair_q[i] <= half_bank[i][2:1];
      end
    end
  end

  // ---------------------------------------------------------------- second entries
  // A second half is offered at its bank when no agent requests there, and
  // it is written there only with the last half of its head.
  logic [2:0] nx_bank   [0:3];
  logic [7:0] nx_at;
  logic [1:0] nx_granted [0:7];
  logic [1:0] nx_held;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      nx_held[h] = guard_valid[1-h] && guard_dwaddr[(1-h)*14+:14] == nx_dwaddr[h*14+:14];
    end
    for (int k = 0; k < 4; k++) begin
      nx_bank[k] = {nx_dwaddr[(k/2)*14+:2], 1'(k % 2)};
    end
    for (int b = 0; b < 8; b++) begin
      nx_at[b] = 1'b0;
      for (int h = 0; h < 2; h++) begin
        nx_granted[b][h] = nx_gnt[h*2+b%2] && nx_bank[h*2+b%2] == 3'(b);
        nx_at[b]         = nx_at[b] || nx_granted[b][h];
      end
    end
  end

  // ==========================================================================
  // Requests and grants seen per bank
  // ==========================================================================

  logic [2:0] offer      [0:7];
  logic [2:0] granted    [0:7];
  logic [1:0] ld_offer   [0:7];
  logic [1:0] ld_granted [0:7];
  logic [1:0] st_offer   [0:7];
  logic [1:0] st_granted [0:7];
  logic [1:0] pf_offer   [0:7];
  logic [1:0] pf_granted [0:7];
  logic [1:0] nx_offer   [0:7];
  logic [2:0] grants     [0:7];
  logic [7:0] failed_sc;
  logic [7:0] quiet;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      grants[b]    = 3'd0;
      failed_sc[b] = 1'b0;
      for (int h = 0; h < 2; h++) begin
        int i;
        i = h * 2 + b % 2;

        // a candidate is the lowest request of its hart at the bank
        pf_offer[b][h] = 1'b0;
        for (int c = 0; c < 4; c++) begin
          int j;
          j = (h * 4 + c) * 2 + b % 2;
          if (pf_valid[j] && cand_bank[j] == 3'(b)) begin
            pf_offer[b][h] = 1'b1;
          end
        end
        pf_granted[b][h] = cand_fill_at[b] && bank_lane[b*2+:2] == 2'(h);
        ld_offer[b][h]   = 1'b0;
        ld_granted[b][h] = 1'b0;
        for (int w = 0; w < 2; w++) begin
          if (ld_valid[h*2+w] && ld_waddr[(h*2+w)*15+:3] == 3'(b)) begin
            ld_offer[b][h] = 1'b1;
          end
          if (ld_gnt[h*2+w] && ld_waddr[(h*2+w)*15+:3] == 3'(b)) begin
            ld_granted[b][h] = 1'b1;
            grants[b]        = grants[b] + 3'd1;
          end
        end
        // the store half counts its fill grant as a turn like its writing grant
        st_offer[b][h]   = half_offer[i] && half_bank[i] == 3'(b);
        st_granted[b][h] = (half_gnt[i] || half_fill_gnt[i]) && half_bank[i] == 3'(b);
        grants[b]        = grants[b] + 3'(st_granted[b][h]) + 3'(pf_granted[b][h]);
        offer[b][h]      = ld_offer[b][h] || st_offer[b][h] || pf_offer[b][h];
        granted[b][h]    = ld_granted[b][h] || st_granted[b][h] || pf_granted[b][h];
        if (half_gnt[i] && half_bank[i] == 3'(b) && half_sc[i] && !sc_ok[h]) begin
          failed_sc[b] = 1'b1;
        end
        nx_offer[b][h]   = nx_valid[i] && nx_bank[i] == 3'(b) && !nx_held[h] && !held[h] &&
                           !init_busy;
      end
      offer[b][2]   = (half_offer[4 + b%2] && half_bank[4 + b%2] == 3'(b));
      granted[b][2] = (half_gnt[4 + b%2] || half_fill_gnt[4 + b%2]) &&
                      half_bank[4 + b%2] == 3'(b);
      grants[b]     = grants[b] + 3'(granted[b][2]);
      // no agent requests the bank
      quiet[b]      = init_busy || offer[b] == 3'b000;
    end
  end

  // ==========================================================================
  // Tracking state
  // ==========================================================================

  logic [1:0]  agent_count_q [0:7][0:2];
  logic [2:0]  ld_count_q    [0:3];
  logic [2:0]  st_count_q    [0:3];
  logic [1:0]  own_count_q   [0:3];
  logic [3:0]  st_waiting_q;
  logic [3:0]  st_phase_q;
  logic [3:0]  ld_waiting_q;
  logic [59:0] ld_waddr_q;
  logic [27:0] st_dwaddr_q;
  logic [3:0]  st_kind_q;
  logic [7:0]  gave_way_q    [0:1];
  logic [7:0]  own_turn_q    [0:1];

  function automatic logic [2:0] sat_add(input logic [2:0] count, input logic [2:0] more);
    logic [3:0] sum;
    sum = count + more;
    return sum > 4'd7 ? 3'd7 : sum[2:0];
  endfunction

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      st_waiting_q <= '0;
      st_phase_q   <= '0;
      ld_waiting_q <= '0;
      ld_waddr_q   <= '0;
      st_dwaddr_q  <= '0;
      st_kind_q    <= '0;
      gave_way_q   <= '{default: '0};
      own_turn_q   <= '{default: '0};
      for (int b = 0; b < 8; b++) begin
        for (int a = 0; a < 3; a++) agent_count_q[b][a] <= '0;
      end
      for (int i = 0; i < 4; i++) begin
        ld_count_q[i]  <= '0;
        st_count_q[i]  <= '0;
        own_count_q[i] <= '0;
      end
    end else begin
      ld_waddr_q  <= ld_waddr;
      st_dwaddr_q <= st_dwaddr;
      st_kind_q   <= st_kind;
      for (int b = 0; b < 8; b++) begin
        for (int a = 0; a < 3; a++) begin
          if (!offer[b][a] || granted[b][a]) begin
            agent_count_q[b][a] <= 2'd0;
          end else if (grants[b] != 3'd0 && agent_count_q[b][a] != 2'd3) begin
            agent_count_q[b][a] <= agent_count_q[b][a] + 2'd1;
          end
        end
        for (int h = 0; h < 2; h++) begin
          gave_way_q[h][b] <= (gave_way_q[h][b] || (st_offer[b][h] && ld_granted[b][h])) &&
                              !st_granted[b][h];
          own_turn_q[h][b] <= ld_offer[b][h] && !ld_granted[b][h] &&
                              (own_turn_q[h][b] || st_granted[b][h]);
        end
      end
      for (int i = 0; i < 4; i++) begin
        logic [2:0] ld_bank;
        logic [2:0] st_bank;
        logic       ld_same;
        ld_bank = ld_waddr[i*15+:3];
        st_bank = half_bank[i];
        ld_same = ld_waiting_q[i] && ld_waddr[i*15+:15] == ld_waddr_q[i*15+:15];
        ld_waiting_q[i] <= ld_valid[i] && !ld_gnt[i];
        st_waiting_q[i] <= st_offer[st_bank][i/2] && !st_granted[st_bank][i/2];
        st_phase_q[i]   <= fill_of[i];
        if (!ld_valid[i] || ld_gnt[i]) begin
          ld_count_q[i]  <= 3'd0;
          own_count_q[i] <= 2'd0;
        end else begin
          ld_count_q[i]  <= sat_add(ld_same ? ld_count_q[i] : 3'd0, grants[ld_bank]);
          own_count_q[i] <= (ld_same ? own_count_q[i] : 2'd0) +
                            2'((st_granted[ld_bank][i/2] || pf_granted[ld_bank][i/2]) &&
                               own_count_q[i] != 2'd3);
        end
        if (!st_offer[st_bank][i/2] || st_granted[st_bank][i/2]) begin
          st_count_q[i] <= 3'd0;
        end else begin
          st_count_q[i] <= sat_add(st_waiting_q[i] && st_phase_q[i] == fill_of[i] &&
                                   st_dwaddr[(i/2)*14+:14] == st_dwaddr_q[(i/2)*14+:14] &&
                                   st_kind[(i/2)*2+:2] == st_kind_q[(i/2)*2+:2]
                                   ? st_count_q[i] : 3'd0, grants[st_bank]);
        end
      end
    end
  end

  // ---------------------------------------------------------------- injection expected
  logic [3:0] fresh;
  logic [7:0] inj_expect;
  logic [1:0] used_expect;
  logic [7:0] inj_of_hart [0:1];
  logic [1:0] st_ret;
  logic [1:0] lr_ret;
  logic [1:0][2:0] st_bank_now;
  logic [1:0][2:0] dma_bank_now;

  always_comb begin
    inj_expect = '0;
    for (int i = 0; i < 4; i++) begin
      fresh[i] = st_gnt[i] && half_write[i] && !(half_sc[i] && !sc_ok[i/2]) &&
                 !(half_fill[i] && fill_ue_at[half_bank[i]][freg_at[half_bank[i]]]);
    end
    for (int h = 0; h < 2; h++) begin
      used_expect[h] = inj_armed[h] && (fresh[h*2] || fresh[h*2+1]);
      if (inj_armed[h] && fresh[h*2]) begin
        inj_expect[half_bank[h*2]] = 1'b1;
      end else if (inj_armed[h] && fresh[h*2+1]) begin
        inj_expect[half_bank[h*2+1]] = 1'b1;
      end
      for (int b = 0; b < 8; b++) begin
        inj_of_hart[h][b] = bank_inj[b] && lane_at[b] == 2'(h);
      end
      st_ret[h]      = |st_gnt[h*2+:2] && (st_kind[h*2+:2] == KIND_LR ||
                                           st_kind[h*2+:2] == KIND_AMO);
      lr_ret[h]      = |st_gnt[h*2+:2] && st_kind[h*2+:2] == KIND_LR;
      st_bank_now[h] = st_gnt[h*2] ? half_bank[h*2] : half_bank[h*2+1];
      dma_bank_now[h] = half_bank[4+h];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // ---------------------------------------------------------------- grants follow requests
  p_ld_presented:  assert property ((ld_gnt & ~ld_valid) == 4'b0000);
  p_st_presented:  assert property ((st_gnt & ~st_valid) == 4'b0000);
  p_dma_presented: assert property ((dma_gnt & ~dma_valid) == 2'b00);

  // ---------------------------------------------------------------- held writes
  p_st_held0:      assert property (held[0] |-> st_gnt[1:0] == 2'b00);
  p_st_held1:      assert property (held[1] |-> st_gnt[3:2] == 2'b00);
  p_dma_held:      assert property (dma_held |-> dma_gnt == 2'b00);

  // ---------------------------------------------------------------- initialization
  p_init_quiet:    assert property (init_busy |-> ld_gnt == 4'b0000 && st_gnt == 4'b0000 &&
                                                  dma_gnt == 2'b00 && bank_req == 8'h00);

  // ---------------------------------------------------------------- writes seen by the guards
  p_wr_valid0:     assert property (wr_valid[0] == ((st_valid[1:0] != 2'b00 || st_atom[0]) &&
                                                    st_kind[1:0] != KIND_LR));
  p_wr_valid1:     assert property (wr_valid[1] == ((st_valid[3:2] != 2'b00 || st_atom[1]) &&
                                                    st_kind[3:2] != KIND_LR));

  // ---------------------------------------------------------------- last word of a write granted
  p_wr_last0:      assert property (wr_last[0] == (st_gnt[1:0] != 2'b00 &&
                                                   (st_valid[1:0] & ~st_gnt[1:0]) == 2'b00 &&
                                                   st_kind[1:0] != KIND_LR));
  p_wr_last1:      assert property (wr_last[1] == (st_gnt[3:2] != 2'b00 &&
                                                   (st_valid[3:2] & ~st_gnt[3:2]) == 2'b00 &&
                                                   st_kind[3:2] != KIND_LR));
  p_wr_last_dma:   assert property (wr_last[2] == (dma_gnt != 2'b00 &&
                                                   (dma_valid & ~dma_gnt) == 2'b00 && dma_we));

  // ---------------------------------------------------------------- returns two cycles after the grant
  p_ld_return:     assert property (##2 ld_rvalid == $past(ld_gnt, 2));
  p_st_return:     assert property (##2 st_rvalid == $past(st_ret, 2));
  p_dma_return:    assert property (##2 dma_rvalid == $past(dma_we ? 2'b00 : dma_gnt, 2));

  // ---------------------------------------------------------------- fill grants and second writes reported
  p_st_fgnt:       assert property (st_fgnt == half_fill_gnt[3:0]);
  p_pf_gnt:        assert property (pf_gnt == cand_fill_gnt);
  p_wr2_gnt:       assert property (wr2_gnt == {nx_gnt[3:2] != 2'b00, nx_gnt[1:0] != 2'b00});

  // ---------------------------------------------------------------- injection applied
  p_inj_banks:     assert property (bank_inj == inj_expect);

  for (genvar b = 0; b < 8; b++) begin : g_bank
    p_one_grant:   assert property (grants[b] <= 3'd1);
    p_one_access:  assert property (grants[b] + 3'(nx_granted[b][0]) + 3'(nx_granted[b][1]) <= 3'd1);
    p_bank_req:    assert property (bank_req[b] == ((grants[b] != 3'd0 && !failed_sc[b]) || nx_at[b]));
    p_nx_idle:     assert property (nx_at[b] |-> quiet[b] && !init_busy && grants[b] == 3'd0);
    p_nx_hold:     assert property (bank_hold[b] == (quiet[b] && nx_offer[b] != 2'b00));
    p_fill_owned:  assert property (fill_at[b] |-> fill_owned[b]);
    p_fill_agent:  assert property (fill_at[b] |-> agent_at[b] == lane_at[b]);
    p_fill_free:   assert property (fill_at[b] && lane_at[b] == AGENT_DMA
                                    |-> !(dphase_q[4 + b%2] && fill_pair_q[4 + b%2] == 2'(b / 2)));
    p_fill_row:    assert property (fill_owned[b] && !cand_fill_at[b]
                                    |-> row_at[b] == half_row[lane_at[b] * 2 + b % 2] &&
                                        freg_at[b] == half_freg[lane_at[b] * 2 + b % 2]);
    p_cand_row:    assert property (cand_fill_at[b]
                                    |-> row_at[b] == cand_row[cand_of[b]] &&
                                        freg_at[b] == {lane_at[b][0], pf_freg[cand_of[b]]});
    p_cand_quiet:  assert property (cand_fill_at[b] |-> !ld_offer[b][lane_at[b][0]] &&
                                                        !st_offer[b][lane_at[b][0]]);
    p_frel_route:  assert property (bank_frel[b*5+:5] == {1'b0, st_frel[(8+b)*2+:2], st_frel[b*2+:2]});
    p_frel_fill:   assert property (fill_at[b] && freg_at[b] <= FREG_DMA |-> !bank_frel[b*5+freg_at[b]]);
    p_frel_write:  assert property (bank_req[b] && (op_at[b] == OP_MERGE || op_at[b] == OP_AMO) &&
                                    freg_at[b] <= FREG_DMA |-> !bank_frel[b*5+freg_at[b]]);
    p_inj_grant:   assert property (bank_inj[b] |-> bank_req[b] && lane_at[b] <= 2'd1 &&
                                                    inj_armed[lane_at[b][0]] &&
                                                    (op_at[b] == OP_WRITE || op_at[b] == OP_MERGE ||
                                                     op_at[b] == OP_AMO));
    p_inj_fresh:   assert property (bank_inj[b] |-> !((op_at[b] == OP_AMO ||
                                                       (op_at[b] == OP_MERGE &&
                                                        st_wmask[lane_at[b][0]*8+(b%2)*4+:4] != 4'hf)) &&
                                                      fill_ue_at[b][freg_at[b]]));
    p_fair_hart0:  assert property (agent_count_q[b][0] <= 2'd2);
    p_fair_hart1:  assert property (agent_count_q[b][1] <= 2'd2);
    p_fair_dma:    assert property (agent_count_q[b][2] <= 2'd2);

    for (genvar h = 0; h < 2; h++) begin : g_hart
      p_ld_fields:  assert property (ld_granted[b][h]
                                     |-> op_at[b] == OP_READ && lane_at[b] == 2'(h) &&
                                         agent_at[b] == 2'(h) &&
                                         row_at[b] == (ld_gnt[h*2] && ld_waddr[h*30+:3] == 3'(b) ?
                                                       ld_waddr[h*30+3+:12] :
                                                       ld_waddr[h*30+15+3+:12]));
      p_gave_way:   assert property (gave_way_q[h][b] && !own_turn_q[h][b] && st_offer[b][h]
                                     |-> !ld_granted[b][h]);
      p_load_first: assert property ((!gave_way_q[h][b] && !st_full[h] || own_turn_q[h][b]) &&
                                     ld_offer[b][h] |-> !st_granted[b][h]);
      p_full_first: assert property (st_full[h] && !own_turn_q[h][b] && st_offer[b][h]
                                     |-> !ld_granted[b][h]);
    end
  end

  for (genvar i = 0; i < 6; i++) begin : g_half
    localparam logic [1:0] LANE = 2'(i / 2);

    p_gnt_op:      assert property (half_gnt[i]
                                    |-> op_at[half_bank[i]] != OP_FILL &&
                                        op_at[half_bank[i]] == (!half_write[i] ? OP_READ  :
                                                                !fill_of[i]    ? OP_WRITE :
                                                                half_amo[i]    ? OP_AMO   : OP_MERGE));
    p_gnt_fields:  assert property (half_gnt[i]
                                    |-> lane_at[half_bank[i]] == LANE &&
                                        agent_at[half_bank[i]] == (i < 4 ? LANE : AGENT_DMA) &&
                                        row_at[half_bank[i]] == half_row[i]);
    p_after_fill:  assert property (half_gnt[i] && (half_fill[i] || fill_of[i])
                                    |-> fill_of[i] && ripe_of[i] && freg_at[half_bank[i]] == half_freg[i]);
    p_fill_only:   assert property (half_fill_gnt[i] |-> !half_gnt[i]);
    if (i >= 4) begin : g_dma_row
      p_dma_row:   assert property (fill_of[i] && half_gnt[i]
                                    |-> fill_row_q[i] == half_row[i] &&
                                        fill_pair_q[i] == half_bank[i][2:1]);
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_dma
    p_dma_poison:  assert property (dma_poison[e] == (dma_gnt[e] &&
                                                      op_at[half_bank[4+e]] == OP_MERGE &&
                                                      fill_ue_at[half_bank[4+e]][4] &&
                                                      dma_wstrb[e*4+:4] != 4'hf));
    p_dma_rue:     assert property (##2 dma_rvalid[e] |-> dma_rue[e] == bank_rue[$past(dma_bank_now[e], 2)]);
  end

  for (genvar h = 0; h < 2; h++) begin : g_lane_hart
    p_lr_ue:       assert property (##2 lr_ue[h] == ($past(lr_ret[h], 2) &&
                                                     bank_rue[$past(st_bank_now[h], 2)]));
    p_st_rue:      assert property (##2 st_rvalid[h] |-> st_rue[h] == bank_rue[$past(st_bank_now[h], 2)]);
    p_inj_used:    assert property (inj_used[h] == used_expect[h] &&
                                    inj_used[h] == (inj_of_hart[h] != 8'h00));
  end

  // ---------------------------------------------------------------- second writes of each hart
  for (genvar h = 0; h < 2; h++) begin : g_second
    p_nx_presented: assert property ((nx_gnt[h*2+:2] & ~nx_valid[h*2+:2]) == 2'b00);
    p_nx_head:      assert property (nx_gnt[h*2+:2] != 2'b00 |-> leave[h] && !nx_held[h]);

    for (genvar e = 0; e < 2; e++) begin : g_half
      localparam int K = h * 2 + e;

      p_nx_fields: assert property (nx_gnt[K]
                                    |-> op_at[nx_bank[K]] == (nx_fill[K] ? OP_MERGE : OP_WRITE) &&
                                        lane_at[nx_bank[K]] == 2'(h) && agent_at[nx_bank[K]] == 2'(h) &&
                                        row_at[nx_bank[K]] == nx_dwaddr[h*14+2+:12] &&
                                        freg_at[nx_bank[K]] == {1'(h), nx_freg[K]} &&
                                        wsel_at[nx_bank[K]] == 5'(1 << (h * 2 + 1)) &&
                                        !bank_inj[nx_bank[K]]);
    end
  end

  // ---------------------------------------------------------------- DMA phase
  p_shift_dma:     assert property (dma_fill_q == dphase_q[5:4] && dma_ripe_q == dripe_q[5:4]);

  for (genvar i = 0; i < 4; i++) begin : g_lane
    p_ld_bound:    assert property (ld_count_q[i] <= 3'd5);
    p_st_bound:    assert property (st_count_q[i] <= 3'd5);
    p_own_turn:    assert property (own_count_q[i] <= 2'd1);
    p_ld_rue:      assert property (##2 ld_rvalid[i] |-> ld_rue[i] == bank_rue[$past(ld_waddr[i*15+:3], 2)]);
  end

endmodule

bind crw_bxb crw_bxb_props u_bxb_props (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .ld_valid    (ld_valid),
    .ld_waddr    (ld_waddr),
    .ld_gnt      (ld_gnt),
    .ld_rvalid   (ld_rvalid),
    .ld_rue      (ld_rue),
    .st_valid    (st_valid),
    .st_atom     (st_atom),
    .st_dwaddr   (st_dwaddr),
    .st_wmask    (st_wmask),
    .st_kind     (st_kind),
    .st_full     (st_full),
    .st_fill     (st_fill),
    .st_ripe     (st_ripe),
    .st_freg     (st_freg),
    .st_fwait    (st_fwait),
    .st_frel     (st_frel),
    .nx_valid    (nx_valid),
    .nx_dwaddr   (nx_dwaddr),
    .nx_fill     (nx_fill),
    .nx_freg     (nx_freg),
    .pf_valid    (pf_valid),
    .pf_dwaddr   (pf_dwaddr),
    .pf_freg     (pf_freg),
    .st_gnt      (st_gnt),
    .st_fgnt     (st_fgnt),
    .nx_gnt      (nx_gnt),
    .pf_gnt      (pf_gnt),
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
    .lr_ue       (lr_ue),
    .wr_valid    (wr_valid),
    .wr_last     (wr_last),
    .wr2_gnt     (wr2_gnt),
    .init_busy   (init_busy),
    .inj_armed   (inj_armed),
    .inj_used    (inj_used),
    .bank_req    (bank_req),
    .bank_op     (bank_op),
    .bank_lane   (bank_lane),
    .bank_agent  (bank_agent),
    .bank_row    (bank_row),
    .bank_freg   (bank_freg),
    .bank_wsel   (bank_wsel),
    .bank_inj    (bank_inj),
    .bank_hold   (bank_hold),
    .bank_frel   (bank_frel),
    .bank_rue    (bank_rue),
    .bank_fill_ue(bank_fill_ue),
    .dma_fill_q  (dma_fill_q),
    .dma_ripe_q  (dma_ripe_q)
);
