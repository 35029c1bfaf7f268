// ============================================================================
// crw_bxb_formal.sv : Proof harness for the crossbar
// ============================================================================

module crw_bxb_formal (
    input logic         clk,
    input logic [3:0]   ld_valid,
    input logic [59:0]  ld_waddr,
    input logic [3:0]   st_valid,
    input logic [1:0]   st_atom,
    input logic [27:0]  st_dwaddr,
    input logic [127:0] st_wdata,
    input logic [15:0]  st_wmask,
    input logic [3:0]   st_kind,
    input logic [7:0]   st_func,
    input logic [1:0]   st_full,
    input logic [3:0]   st_fill,
    input logic [3:0]   st_ripe,
    input logic [3:0]   st_freg,
    input logic [3:0]   st_wo_freg,
    input logic [3:0]   st_fwait,
    input logic [31:0]  st_frel,
    input logic [3:0]   nx_valid,
    input logic [27:0]  nx_dwaddr,
    input logic [127:0] nx_wdata,
    input logic [15:0]  nx_wmask,
    input logic [3:0]   nx_fill,
    input logic [3:0]   nx_freg,
    input logic [15:0]  pf_valid,
    input logic [111:0] pf_dwaddr,
    input logic [15:0]  pf_freg,
    input logic [1:0]   dma_valid,
    input logic         dma_we,
    input logic [13:0]  dma_dwaddr,
    input logic [63:0]  dma_wdata,
    input logic [7:0]   dma_wstrb,
    input logic [1:0]   sc_ok,
    input logic [1:0]   guard_valid,
    input logic [27:0]  guard_dwaddr,
    input logic         init_busy,
    input logic [1:0]   inj_armed,
    input logic [255:0] bank_rdata,
    input logic [7:0]   bank_rue,
    input logic [39:0]  bank_fill_ue
);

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

  // ---------------------------------------------------------------- reset
  // Reset is asserted in the first cycle only.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_ni = started;

  // ---------------------------------------------------------------- design
  logic [3:0]  ld_gnt;
  logic [3:0]  ld_rvalid;
  logic [3:0]  ld_rue;
  logic [3:0]  st_gnt;
  logic [3:0]  st_fgnt;
  logic [3:0]  nx_gnt;
  logic [15:0] pf_gnt;
  logic [1:0]  st_held;
  logic [1:0]  st_rvalid;
  logic [1:0]  st_rue;
  logic [1:0]  dma_gnt;
  logic [1:0]  dma_poison;
  logic [1:0]  dma_rvalid;
  logic [1:0]  dma_rue;
  logic [1:0]  lr_gnt;
  logic [1:0]  lr_ue;
  logic [2:0]  wr_valid;
  logic [2:0]  wr_last;
  logic [1:0]  wr2_gnt;
  logic [1:0]  inj_used;
  logic [7:0]  bank_req;
  logic [23:0] bank_op;
  logic [15:0] bank_lane;
  logic [15:0] bank_agent;
  logic [95:0] bank_row;
  logic [23:0] bank_freg;
  logic [39:0] bank_wsel;
  logic [7:0]  bank_inj;
  logic [7:0]  bank_hold;
  logic [39:0] bank_frel;
  logic [479:0] bank_wo_row;
  logic [119:0] bank_wo_op;
  logic [119:0] bank_wo_rel;

  crw_bxb dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .ld_valid    (ld_valid),
      .ld_waddr    (ld_waddr),
      .ld_gnt      (ld_gnt),
      .ld_rvalid   (ld_rvalid),
      .ld_rdata    (),
      .ld_rue      (ld_rue),
      .st_valid    (st_valid),
      .st_atom     (st_atom),
      .st_dwaddr   (st_dwaddr),
      .st_wdata    (st_wdata),
      .st_wmask    (st_wmask),
      .st_kind     (st_kind),
      .st_func     (st_func),
      .st_full     (st_full),
      .st_fill     (st_fill),
      .st_ripe     (st_ripe),
      .st_freg     (st_freg),
      .st_wo_freg  (st_wo_freg),
      .st_fwait    (st_fwait),
      .st_frel     (st_frel),
      .nx_valid    (nx_valid),
      .nx_dwaddr   (nx_dwaddr),
      .nx_wdata    (nx_wdata),
      .nx_wmask    (nx_wmask),
      .nx_fill     (nx_fill),
      .nx_freg     (nx_freg),
      .pf_valid    (pf_valid),
      .pf_dwaddr   (pf_dwaddr),
      .pf_freg     (pf_freg),
      .st_gnt      (st_gnt),
      .st_fgnt     (st_fgnt),
      .nx_gnt      (nx_gnt),
      .pf_gnt      (pf_gnt),
      .st_held     (st_held),
      .st_rvalid   (st_rvalid),
      .st_rdata    (),
      .st_rue      (st_rue),
      .dma_valid   (dma_valid),
      .dma_we      (dma_we),
      .dma_dwaddr  (dma_dwaddr),
      .dma_wdata   (dma_wdata),
      .dma_wstrb   (dma_wstrb),
      .dma_gnt     (dma_gnt),
      .dma_poison  (dma_poison),
      .dma_rvalid  (dma_rvalid),
      .dma_rdata   (),
      .dma_rue     (dma_rue),
      .sc_ok       (sc_ok),
      .guard_valid (guard_valid),
      .guard_dwaddr(guard_dwaddr),
      .lr_gnt      (lr_gnt),
      .sc_gnt      (),
      .lr_ue       (lr_ue),
      .wr_valid    (wr_valid),
      .wr_dwaddr   (),
      .wr_gnt      (),
      .wr_last     (wr_last),
      .wr2_gnt     (wr2_gnt),
      .wr2_dwaddr  (),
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
      .bank_wo_data(),
      .bank_wo_mask(),
      .bank_wo_freg(),
      .bank_wo_func(),
      .bank_wo_row (bank_wo_row),
      .bank_wo_op  (bank_wo_op),
      .bank_wo_rel (bank_wo_rel),
      .bank_inj    (bank_inj),
      .bank_hold   (bank_hold),
      .bank_frel   (bank_frel),
      .bank_rdata  (bank_rdata),
      .bank_rue    (bank_rue),
      .bank_fill_ue(bank_fill_ue)
  );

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

  // A head half that waits for its first FILL offers nothing.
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

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      dphase_q <= '0;
      dripe_q  <= '0;
    end else begin
      dphase_q <= ((dphase_q | half_fill_gnt) & ~half_gnt) & 8'h30;
      dripe_q  <= (dphase_q & ~half_gnt) & 8'h30;
    end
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
  // Lane behaviour assumed of the harts and the DMA engine
  // ==========================================================================

  // ---------------------------------------------------------------- last cycle
  logic [3:0]  ld_wait_q;
  logic [59:0] ld_waddr_q;
  logic [3:0]  st_wait_q;
  logic [27:0] st_dwaddr_q;
  logic [3:0]  st_kind_q;
  logic [1:0]  dma_wait_q;
  logic [13:0] dma_dwaddr_q;
  logic        dma_we_q;
  logic [1:0]  ld_pending_q;
  logic [1:0]  full_spent_q;
  logic [3:0]  st_done_q;
  logic [1:0]  dma_done_q;
  logic [1:0]  lane_busy_q;
  logic [1:0]  st_full_q;
  logic [1:0]  atom_phase_q;
  logic [1:0]  atom_half_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ld_wait_q    <= '0;
      st_wait_q    <= '0;
      dma_wait_q   <= '0;
      ld_pending_q <= '0;
      full_spent_q <= '0;
      st_done_q    <= '0;
      dma_done_q   <= '0;
      lane_busy_q  <= '0;
      st_full_q    <= '0;
      atom_phase_q <= '0;
    end else begin
      ld_wait_q  <= ld_valid & ~ld_gnt;
      dma_wait_q <= dma_valid & ~dma_gnt;
      for (int h = 0; h < 2; h++) begin
        st_wait_q[h*2+:2] <= (st_kind[h*2+:2] == KIND_STORE) ? st_valid[h*2+:2] & ~st_gnt[h*2+:2]
                                                              : 2'b00;
        ld_pending_q[h]   <= |(ld_valid[h*2+:2] & ~ld_gnt[h*2+:2]);
        lane_busy_q[h]    <= |st_valid[h*2+:2];
        // the head entry completes, leaves or changes while the load waits
        full_spent_q[h]   <= |(ld_valid[h*2+:2] & ~ld_gnt[h*2+:2]) &&
                             (full_spent_q[h] ||
                              (|st_valid[h*2+:2] &&
                               (st_valid[h*2+:2] & ~st_gnt[h*2+:2]) == 2'b00) ||
                              (lane_busy_q[h] &&
                               (st_valid[h*2+:2] == 2'b00 ||
                                st_dwaddr[h*14+:14] != st_dwaddr_q[h*14+:14] ||
                                st_kind[h*2+:2] != st_kind_q[h*2+:2])));
        // an atomic whose fill is granted stays at the head up to its writing grant
        atom_phase_q[h]   <= (atom_phase_q[h] || (st_kind[h*2+:2] == KIND_AMO &&
                                                  |half_fill_gnt[h*2+:2])) &&
                             !(|st_gnt[h*2+:2]);
        if (!atom_phase_q[h]) begin
          atom_half_q[h]  <= half_fill_gnt[h*2+1];
        end
      end
      st_full_q <= st_full;
      // a granted half stays off the lane while the other half of its word waits
      for (int i = 0; i < 4; i++) begin
        st_done_q[i] <= (st_done_q[i] || st_gnt[i]) && st_valid[i^1] && !st_gnt[i^1];
      end
      for (int e = 0; e < 2; e++) begin
        dma_done_q[e] <= (dma_done_q[e] || dma_gnt[e]) && dma_valid[e^1] && !dma_gnt[e^1];
      end
    end
    ld_waddr_q   <= ld_waddr;
    st_dwaddr_q  <= st_dwaddr;
    st_kind_q    <= st_kind;
    dma_dwaddr_q <= dma_dwaddr;
    dma_we_q     <= dma_we;
  end

  // The lane task of the store-buffer proofs proves the store-lane rules
  // below at the ports of crw_stb. The load, full-buffer and DMA rules are
  // assumed only.
  always_comb begin
    if (rst_ni) begin
      for (int h = 0; h < 2; h++) begin
        // both words of a misaligned load sit at adjacent word addresses
        if (ld_valid[h*2] && ld_valid[h*2+1]) begin
          assume (ld_waddr[(h*2+1)*15+:15] == ld_waddr[(h*2)*15+:15] + 15'd1);
        end

        // A full store buffer drains its head entry before the waiting load,
        // and then has room, because the load holds the issue slot and nothing
        // is allocated meanwhile.
        if (ld_pending_q[h] && !st_full_q[h]) begin
          assume (!st_full[h]);
        end
        if (full_spent_q[h]) begin
          assume (!st_full[h]);
        end

        // an atomic uses one half of the lane
        if (st_kind[h*2+:2] != KIND_STORE) begin
          assume (st_valid[h*2+:2] != 2'b11);
        end

        // the waiting load holds the issue slot, so no atomic reaches the
        // store lane meanwhile
        if (ld_pending_q[h] && st_valid[h*2+:2] != 2'b00) begin
          assume (st_kind[h*2+:2] == KIND_STORE);
        end

        if (st_wait_q[h*2+:2] != 2'b00) begin
          assume (st_dwaddr[h*14+:14] == st_dwaddr_q[h*14+:14]);
          assume (st_kind[h*2+:2] == st_kind_q[h*2+:2]);
        end

        // An AMO past its fill may leave the lane while a guard holds it, but
        // it comes back unchanged, because it stays at the head.
        if (atom_phase_q[h]) begin
          assume (st_dwaddr[h*14+:14] == st_dwaddr_q[h*14+:14]);
          assume (st_kind[h*2+:2] == KIND_AMO);
          assume (!st_valid[h*2 + !atom_half_q[h]]);
        end
      end

      // Fill phases come from the store buffer, ripe one cycle after the
      // fill at the earliest and only for a store or AMO. The second is
      // shown only behind a plain store head with one half left.
      assume ((st_ripe & ~st_fill) == 4'b0000);
      for (int h = 0; h < 2; h++) begin
        if (nx_valid[h*2+:2] != 2'b00) begin
          assume (st_kind[h*2+:2] == KIND_STORE && ^st_valid[h*2+:2]);
        end
        if (st_fill[h*2+:2] != 2'b00) begin
          assume (st_kind[h*2+:2] == KIND_STORE || st_kind[h*2+:2] == KIND_AMO);
        end
      end

      assume ((st_valid & st_done_q) == 4'b0000);
      assume ((dma_valid & dma_done_q) == 2'b00);

      // a request stays on its lane until granted
      for (int i = 0; i < 4; i++) begin
        if (ld_wait_q[i]) begin
          assume (ld_valid[i] && ld_waddr[i*15+:15] == ld_waddr_q[i*15+:15]);
        end
        if (st_wait_q[i]) begin
          assume (st_valid[i]);
        end
      end
      if (dma_wait_q != 2'b00) begin
        assume ((dma_valid & dma_wait_q) == dma_wait_q);
        assume (dma_dwaddr == dma_dwaddr_q && dma_we == dma_we_q);
      end
    end
  end

  // ---------------------------------------------------------------- head FILL wait and offer register
  // A head half holds back its FILL in its first cycle as a holder only, so
  // a half that keeps waiting offers from the next cycle on. A ripe half
  // merges over the register of its grant.
  logic [3:0] fwait_q;
  logic [3:0] fwait_now;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      fwait_now[i] = st_valid[i] && half_fill[i] && !st_fill[i] && st_fwait[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) fwait_q <= '0;
    else         fwait_q <= fwait_now;
  end

  always_comb begin
    if (rst_ni) begin
      assume ((fwait_q & st_wait_q & fwait_now) == 4'b0000);
      assume ((st_ripe & (st_wo_freg ^ st_freg)) == 4'b0000);
    end
  end

  // ---------------------------------------------------------------- fill register release
  // A hart register at a bank is held from its FILL grant up to the MERGE or
  // AMO that names it or its release. The store buffer releases only a held
  // register, and never one that its head or a candidate requests a FILL
  // into, or that a filled head or second half names.
  logic [4:0] hold_q [0:7];
  logic [1:0] rel_of [0:1][0:7];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < 8; b++) begin
        rel_of[h][b] = st_frel[(h*8+b)*2+:2];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 8; b++) begin
      if (!rst_ni) begin
        hold_q[b] <= '0;
      end else begin
        for (int r = 0; r < 4; r++) begin
          if (bank_frel[b*5+r] ||
              (bank_req[b] && (op_at[b] == OP_MERGE || op_at[b] == OP_AMO) && freg_at[b] == 3'(r))) begin
            hold_q[b][r] <= 1'b0;
          end else if (fill_at[b] && freg_at[b] == 3'(r)) begin
            hold_q[b][r] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int h = 0; h < 2; h++) begin
        for (int b = 0; b < 8; b++) begin
          for (int r = 0; r < 2; r++) begin
            if (rel_of[h][b][r]) begin
              assume (hold_q[b][h*2+r]);
            end
          end
        end
        for (int e = 0; e < 2; e++) begin
          int i;
          i = h * 2 + e;
          if ((half_offer[i] && half_fill[i] && !fill_of[i]) || (half_valid[i] && fill_of[i])) begin
            assume (!rel_of[h][half_bank[i]][st_freg[i]]);
          end
          if (nx_valid[i] && nx_fill[i]) begin
            assume (!rel_of[h][nx_bank[i]][nx_freg[i]]);
          end
        end
        for (int j = h * 8; j < h * 8 + 8; j++) begin
          if (pf_valid[j]) begin
            assume (!rel_of[h][cand_bank[j]][pf_freg[j]]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Tracking state
  // ==========================================================================

  // ---------------------------------------------------------------- grants to others while waiting
  logic [1:0] agent_count_q [0:7][0:2];
  logic [2:0] ld_count_q    [0:3];
  logic [2:0] st_count_q    [0:3];
  logic [1:0] own_count_q   [0:3];
  logic [3:0] st_waiting_q;
  logic [3:0] st_phase_q;

  function automatic logic [2:0] sat_add(input logic [2:0] count, input logic [2:0] more);
    logic [3:0] sum;
    sum = count + more;
    return sum > 4'd7 ? 3'd7 : sum[2:0];
  endfunction

  // ---------------------------------------------------------------- drain half that gave way
  logic [7:0] gave_way_q [0:1];
  logic [7:0] own_turn_q [0:1];

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      for (int b = 0; b < 8; b++) begin
        for (int a = 0; a < 3; a++) agent_count_q[b][a] <= '0;
      end
      for (int i = 0; i < 4; i++) begin
        ld_count_q[i]  <= '0;
        st_count_q[i]  <= '0;
        own_count_q[i] <= '0;
      end
      gave_way_q[0] <= '0;
      gave_way_q[1] <= '0;
      own_turn_q[0] <= '0;
      own_turn_q[1] <= '0;
      st_waiting_q  <= '0;
      st_phase_q    <= '0;
    end else begin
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
        st_waiting_q[i] <= st_offer[half_bank[i]][i/2] && !st_granted[half_bank[i]][i/2];
        st_phase_q[i]   <= fill_of[i];
      end

      for (int i = 0; i < 4; i++) begin
        logic [2:0] ld_bank;
        logic [2:0] st_bank;
        logic       ld_same;
        ld_bank = ld_waddr[i*15+:3];
        st_bank = half_bank[i];
        ld_same = ld_wait_q[i] && ld_waddr[i*15+:15] == ld_waddr_q[i*15+:15];
        // a count runs while the same request waits and restarts with a new one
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

  // ---------------------------------------------------------------- returns in flight
  logic [1:2][3:0]      ld_ret_q;
  logic [1:2][0:3][2:0] ld_bank_q;
  logic [1:2][1:0]      st_ret_q;
  logic [1:2][1:0]      lr_ret_q;
  logic [1:2][0:1][2:0] st_bank_q;
  logic [1:2][1:0]      dma_ret_q;
  logic [1:2][0:1][2:0] dma_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      ld_ret_q[1]  <= '0;
      ld_ret_q[2]  <= '0;
      st_ret_q[1]  <= '0;
      st_ret_q[2]  <= '0;
      lr_ret_q[1]  <= '0;
      lr_ret_q[2]  <= '0;
      dma_ret_q[1] <= '0;
      dma_ret_q[2] <= '0;
    end else begin
      ld_ret_q[1]  <= ld_gnt;
      ld_ret_q[2]  <= ld_ret_q[1];
      for (int h = 0; h < 2; h++) begin
        st_ret_q[1][h] <= |st_gnt[h*2+:2] && (st_kind[h*2+:2] == KIND_LR ||
                                              st_kind[h*2+:2] == KIND_AMO);
        lr_ret_q[1][h] <= |st_gnt[h*2+:2] && st_kind[h*2+:2] == KIND_LR;
      end
      st_ret_q[2]  <= st_ret_q[1];
      lr_ret_q[2]  <= lr_ret_q[1];
      dma_ret_q[1] <= dma_we ? 2'b00 : dma_gnt;
      dma_ret_q[2] <= dma_ret_q[1];
    end
    for (int i = 0; i < 4; i++) begin
      ld_bank_q[1][i] <= ld_waddr[i*15+:3];
      ld_bank_q[2][i] <= ld_bank_q[1][i];
    end
    for (int h = 0; h < 2; h++) begin
      st_bank_q[1][h] <= st_gnt[h*2] ? half_bank[h*2] : half_bank[h*2+1];
      st_bank_q[2][h] <= st_bank_q[1][h];
    end
    for (int e = 0; e < 2; e++) begin
      dma_bank_q[1][e] <= half_bank[4+e];
      dma_bank_q[2][e] <= dma_bank_q[1][e];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // ---------------------------------------------------------------- grants follow requests
      a_ld_presented:  assert ((ld_gnt & ~ld_valid) == 4'b0000);
      a_st_presented:  assert ((st_gnt & ~st_valid) == 4'b0000);
      a_dma_presented: assert ((dma_gnt & ~dma_valid) == 2'b00);

      // ---------------------------------------------------------------- held writes
      a_st_held0:      assert (!(held[0] && st_gnt[1:0] != 2'b00));
      a_st_held1:      assert (!(held[1] && st_gnt[3:2] != 2'b00));
      a_dma_held:      assert (!(dma_held && dma_gnt != 2'b00));

      // ---------------------------------------------------------------- initialization
      a_init_quiet:    assert (!init_busy ||
                               (ld_gnt == 4'b0000 && st_gnt == 4'b0000 && dma_gnt == 2'b00 &&
                                bank_req == 8'h00));

      // ---------------------------------------------------------------- writes seen by the guards
      a_wr_valid0:     assert (wr_valid[0] == ((st_valid[1:0] != 2'b00 || st_atom[0]) &&
                                               st_kind[1:0] != KIND_LR));
      a_wr_valid1:     assert (wr_valid[1] == ((st_valid[3:2] != 2'b00 || st_atom[1]) &&
                                               st_kind[3:2] != KIND_LR));

      // ---------------------------------------------------------------- last word of a write granted
      a_wr_last0:      assert (wr_last[0] == (st_gnt[1:0] != 2'b00 &&
                                              (st_valid[1:0] & ~st_gnt[1:0]) == 2'b00 &&
                                              st_kind[1:0] != KIND_LR));
      a_wr_last1:      assert (wr_last[1] == (st_gnt[3:2] != 2'b00 &&
                                              (st_valid[3:2] & ~st_gnt[3:2]) == 2'b00 &&
                                              st_kind[3:2] != KIND_LR));
      a_wr_last_dma:   assert (wr_last[2] == (dma_gnt != 2'b00 &&
                                              (dma_valid & ~dma_gnt) == 2'b00 && dma_we));

      // ---------------------------------------------------------------- returns two cycles after the grant
      a_ld_return:     assert (ld_rvalid == ld_ret_q[2]);
      a_st_return:     assert (st_rvalid == st_ret_q[2]);
      a_dma_return:    assert (dma_rvalid == dma_ret_q[2]);

      // ---------------------------------------------------------------- fill grants reported to the store buffer
      a_st_fgnt:       assert (st_fgnt == half_fill_gnt[3:0]);
      a_pf_gnt:        assert (pf_gnt == cand_fill_gnt);

      // ---------------------------------------------------------------- second writes reported to the guards
      a_wr2_gnt:       assert (wr2_gnt == {nx_gnt[3:2] != 2'b00, nx_gnt[1:0] != 2'b00});
    end
  end

  for (genvar b = 0; b < 8; b++) begin : g_bank
    always_comb begin
      if (rst_ni) begin
        // ---------------------------------------------------------------- one macro access per bank
        a_one_grant:  assert (grants[b] <= 3'd1);
        a_one_access: assert (grants[b] + 3'(nx_granted[b][0]) + 3'(nx_granted[b][1]) <= 3'd1);
        a_bank_req:   assert (bank_req[b] == ((grants[b] != 3'd0 && !failed_sc[b]) || nx_at[b]));

        // ---------------------------------------------------------------- second writes
        // A second half is written only at a bank with no other request, in
        // the cycle in which its head leaves. A bank where one is offered
        // holds its write-back and scrub read.
        if (nx_at[b]) begin
          a_nx_idle:    assert (quiet[b] && !init_busy && grants[b] == 3'd0);
        end
        a_nx_hold:    assert (bank_hold[b] == (quiet[b] && (nx_offer[b] != 2'b00)));

        // ---------------------------------------------------------------- fill grants
        // A fill belongs to a head or DMA half that offers at this bank and
        // needs one, or to a candidate of the hart, and it goes to the row and
        // register of that entry. A DMA fill finds its register free.
        if (fill_at[b]) begin
          a_fill_owned: assert (fill_owned[b]);
          a_fill_agent: assert (bank_agent[b*2+:2] == bank_lane[b*2+:2]);
          a_fill_free:  assert (bank_lane[b*2+:2] != AGENT_DMA ||
                                !(dphase_q[4 + b%2] && fill_pair_q[4 + b%2] == 2'(b / 2)));
        end
        if (fill_owned[b] && !cand_fill_at[b]) begin
          a_fill_row:   assert (row_at[b] == half_row[lane_at[b] * 2 + b % 2] &&
                                freg_at[b] == half_freg[lane_at[b] * 2 + b % 2]);
        end

        // A candidate fills as the lowest request of its hart there, the
        // oldest candidate at the bank first.
        if (cand_fill_at[b]) begin
          a_cand_row:   assert (row_at[b] == cand_row[cand_of[b]] &&
                                freg_at[b] == {lane_at[b][0], pf_freg[cand_of[b]]});
          a_cand_quiet: assert (!ld_offer[b][bank_lane[b*2]] && !st_offer[b][bank_lane[b*2]]);
        end

        // ---------------------------------------------------------------- fill register release
        // The release of each hart register goes to its bank, and the DMA
        // register is never released. No FILL goes into a register released
        // in the same cycle, and no MERGE or AMO names one.
        a_frel_route: assert (bank_frel[b*5+:4] == {rel_of[1][b], rel_of[0][b]} && !bank_frel[b*5+4]);
        a_frel_fill:  assert (!(fill_at[b] && freg_at[b] <= FREG_DMA && bank_frel[b*5+freg_at[b]]));
        a_frel_write: assert (!(bank_req[b] && (op_at[b] == OP_MERGE || op_at[b] == OP_AMO) &&
                                freg_at[b] <= FREG_DMA && bank_frel[b*5+freg_at[b]]));

        // ---------------------------------------------------------------- injection
        if (bank_inj[b]) begin
          a_inj_grant:  assert (bank_req[b] && bank_lane[b*2+:2] <= 2'd1 &&
                                inj_armed[bank_lane[b*2]] &&
                                (bank_op[b*3+:3] == OP_WRITE || bank_op[b*3+:3] == OP_MERGE ||
                                 bank_op[b*3+:3] == OP_AMO));
          a_inj_fresh:  assert (!((bank_op[b*3+:3] == OP_AMO ||
                                   (bank_op[b*3+:3] == OP_MERGE &&
                                    st_wmask[bank_lane[b*2]*8+(b%2)*4+:4] != 4'hf)) &&
                                  fill_ue_at[b][freg_at[b]]));
        end

        // ---------------------------------------------------------------- agent fairness
        a_fair_hart0: assert (agent_count_q[b][0] <= 2'd2);
        a_fair_hart1: assert (agent_count_q[b][1] <= 2'd2);
        a_fair_dma:   assert (agent_count_q[b][2] <= 2'd2);
      end
    end

    // ---------------------------------------------------------------- offers of the granted source
    // The bank takes the row, operation and register of a write from the
    // offer of the selected source, so they equal those of the grant.
    for (genvar s = 0; s < 5; s++) begin : g_offer
      always_comb begin
        if (rst_ni && wsel_at[b][s]) begin
          a_offer_row: assert (bank_wo_row[(b*5+s)*12+:12] == row_at[b]);
          a_offer_op:  assert (bank_wo_op[(b*5+s)*3+:3] == op_at[b]);
          a_offer_rel: assert (bank_wo_rel[(b*5+s)*3+:3] == freg_at[b]);
        end
      end
    end

    for (genvar h = 0; h < 2; h++) begin : g_hart
      always_comb begin
        if (rst_ni) begin
          // ---------------------------------------------------------------- load grants at the bank
          if (ld_granted[b][h]) begin
            a_ld_fields: assert (bank_op[b*3+:3] == OP_READ && bank_lane[b*2+:2] == 2'(h) &&
                                 bank_agent[b*2+:2] == 2'(h) &&
                                 bank_row[b*12+:12] ==
                                 (ld_gnt[h*2] && ld_waddr[h*30+:3] == 3'(b) ?
                                  ld_waddr[h*30+3+:12] : ld_waddr[h*30+15+3+:12]));
          end

          // ---------------------------------------------------------------- own load and drain
          a_gave_way:   assert (!(gave_way_q[h][b] && !own_turn_q[h][b] && st_offer[b][h] &&
                                  ld_granted[b][h]));
          a_load_first: assert (!((!gave_way_q[h][b] && !st_full[h] || own_turn_q[h][b]) &&
                                  ld_offer[b][h] && st_granted[b][h]));
          a_full_first: assert (!(st_full[h] && !own_turn_q[h][b] && st_offer[b][h] &&
                                  ld_granted[b][h]));
        end
      end
    end
  end

  // ---------------------------------------------------------------- writing halves
  for (genvar i = 0; i < 6; i++) begin : g_half
    localparam logic [1:0] LANE = 2'(i / 2);

    always_comb begin
      if (rst_ni) begin
        if (half_gnt[i]) begin
          // The grant writes (or reads an LR or DMA beat), never fills. A
          // filled half is written as a MERGE or AMO, also when a merged
          // store has made it whole since.
          a_gnt_op:      assert (op_at[half_bank[i]] != OP_FILL &&
                                 op_at[half_bank[i]] == (!half_write[i] ? OP_READ  :
                                                         !fill_of[i]    ? OP_WRITE :
                                                         half_amo[i]    ? OP_AMO   : OP_MERGE));
          a_gnt_fields:  assert (lane_at[half_bank[i]] == LANE &&
                                 agent_at[half_bank[i]] == (i < 4 ? LANE : AGENT_DMA) &&
                                 row_at[half_bank[i]] == half_row[i]);

          // A partial half or AMO writes two cycles or more after its fill,
          // over the register that the fill loaded.
          if (half_fill[i] || fill_of[i]) begin
            a_after_fill: assert (fill_of[i] && ripe_of[i] &&
                                  freg_at[half_bank[i]] == half_freg[i]);
          end
          if (i >= 4 && fill_of[i]) begin
            a_dma_row:    assert (fill_row_q[i] == half_row[i] &&
                                  fill_pair_q[i] == half_bank[i][2:1]);
          end
        end

        // the fill of a half is its first grant, and the second comes later
        if (half_fill_gnt[i]) begin
          a_fill_only:   assert (!half_gnt[i]);
        end
      end
    end
  end

  // ---------------------------------------------------------------- DMA poison
  for (genvar e = 0; e < 2; e++) begin : g_dma
    always_comb begin
      if (rst_ni) begin
        a_dma_poison: assert (dma_poison[e] == (dma_gnt[e] && op_at[half_bank[4+e]] == OP_MERGE &&
                                                fill_ue_at[half_bank[4+e]][4] &&
                                                dma_wstrb[e*4+:4] != 4'hf));
        a_dma_rue:    assert (!dma_rvalid[e] || dma_rue[e] == bank_rue[dma_bank_q[2][e]]);
      end
    end
  end

  // ---------------------------------------------------------------- injection expected
  // The armed flip goes to the first writing grant of the hart's store lane
  // that writes a fresh codeword, the even half when both halves do.
  logic [3:0] fresh;
  logic [7:0] inj_expect;
  logic [1:0] used_expect;
  logic [7:0] inj_of_hart [0:1];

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
        inj_of_hart[h][b] = bank_inj[b] && bank_lane[b*2+:2] == 2'(h);
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_lane_hart
    always_comb begin
      if (rst_ni) begin
        // ---------------------------------------------------------------- LR and AMO returns
        a_lr_ue:    assert (lr_ue[h] == (lr_ret_q[2][h] && bank_rue[st_bank_q[2][h]]));
        a_st_rue:   assert (!st_rvalid[h] || st_rue[h] == bank_rue[st_bank_q[2][h]]);

        // ---------------------------------------------------------------- injection applied
        a_inj_used: assert (inj_used[h] == used_expect[h] &&
                            inj_used[h] == (inj_of_hart[h] != 8'h00));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_inj_banks: assert (bank_inj == inj_expect);
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_lane
    always_comb begin
      if (rst_ni) begin
        // ---------------------------------------------------------------- lane progress
        a_ld_bound:  assert (ld_count_q[i] <= 3'd5);
        a_st_bound:  assert (st_count_q[i] <= 3'd5);

        // ---------------------------------------------------------------- one drain turn per load wait
        a_own_turn:  assert (own_count_q[i] <= 2'd1);

        // ---------------------------------------------------------------- load returns
        a_ld_rue:    assert (!ld_rvalid[i] || ld_rue[i] == bank_rue[ld_bank_q[2][i]]);
      end
    end
  end

  // ---------------------------------------------------------------- second writes of each hart
  for (genvar h = 0; h < 2; h++) begin : g_second
    always_comb begin
      if (rst_ni) begin
        a_nx_presented: assert ((nx_gnt[h*2+:2] & ~nx_valid[h*2+:2]) == 2'b00);
        if (nx_gnt[h*2+:2] != 2'b00) begin
          a_nx_head:    assert (leave[h] && !nx_held[h]);
        end
      end
    end

    for (genvar e = 0; e < 2; e++) begin : g_half
      localparam int K = h * 2 + e;

      always_comb begin
        if (rst_ni && nx_gnt[K]) begin
          a_nx_fields: assert (op_at[nx_bank[K]] == (nx_fill[K] ? OP_MERGE : OP_WRITE) &&
                               lane_at[nx_bank[K]] == 2'(h) && agent_at[nx_bank[K]] == 2'(h) &&
                               row_at[nx_bank[K]] == nx_dwaddr[h*14+2+:12] &&
                               freg_at[nx_bank[K]] == {1'(h), nx_freg[K]} &&
                               wsel_at[nx_bank[K]] == 5'(1 << (h * 2 + 1)) &&
                               !bank_inj[nx_bank[K]]);
        end
      end
    end
  end

  // ==========================================================================
  // Phase shift
  // ==========================================================================

  // The crossbar keeps the DMA phases as the model above does.
  always_comb begin
    if (rst_ni) begin
      a_shift_dma: assert (dphase_q[5:4] == dut.dma_fill_q && dripe_q[5:4] == dut.dma_ripe_q);
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  // A filled DMA half is a write beat still waiting.
  for (genvar i = 4; i < 6; i++) begin : g_phase
    always_comb begin
      if (rst_ni) begin
        if (dphase_q[i]) begin
          h_dma_owner: assert (dma_wait_q[i%2] && dma_we_q);
          h_dma_row:   assert (fill_row_q[i] == dma_dwaddr_q[13:2] &&
                               fill_pair_q[i] == dma_dwaddr_q[1:0]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_dma_idle: assert ((dphase_q & 8'hcf) == 8'h00 && (dripe_q & ~dphase_q) == 8'h00);
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_turn
    always_comb begin
      if (rst_ni) begin
        h_gave_way: assert (gave_way_q[h] == dut.gave_way_q[h]);
        h_own_turn: assert (own_turn_q[h] == dut.own_turn_q[h]);
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      c_merge:     cover (st_gnt[0] && op_at[half_bank[0]] == OP_MERGE && bank_inj[half_bank[0]]);
      c_amo_held:  cover (atom_phase_q[1] && held[1] && st_full[0]);
      c_dma_merge: cover (dma_poison[1] && dma_gnt[0]);
      c_ld_wait:   cover (ld_count_q[1] == 3'd5 && ld_gnt[1]);
      c_own_turn:  cover (own_count_q[2] == 2'd1 && ld_gnt[2] && ld_count_q[2] == 3'd4);
      c_st_wait:   cover (st_count_q[3] == 3'd5 && st_gnt[3] && st_fill[3]);
      c_lr_ue:     cover (lr_ue[0] && lr_ue[1]);
      c_cand_fill: cover (cand_fill_at[3] && cand_of[3] == 4'd15);
      c_cand_reg:  cover (cand_fill_at[2] && freg_at[2] == 3'd1 && st_fill[0] && st_freg[0] == 1'b0);
      c_pair:      cover (nx_gnt[1] && op_at[nx_bank[1]] == OP_MERGE && st_gnt[0]);
      c_pair_both: cover (nx_offer[4] == 2'b11 && nx_gnt[2] && !nx_gnt[0]);
      c_release:   cover (bank_frel[2*5+0] && fill_at[2] && freg_at[2] == 3'd1);
    end
  end

endmodule
