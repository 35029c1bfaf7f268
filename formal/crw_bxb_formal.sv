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
    input logic [1:0]   dma_valid,
    input logic         dma_we,
    input logic [13:0]  dma_dwaddr,
    input logic [63:0]  dma_wdata,
    input logic [7:0]   dma_wstrb,
    input logic [1:0]   sc_ok,
    input logic [1:0]   guard_valid,
    input logic [27:0]  guard_dwaddr,
    input logic [255:0] bank_rdata
);

  localparam logic [1:0] KIND_STORE = 2'd0;
  localparam logic [1:0] KIND_LR    = 2'd1;
  localparam logic [1:0] KIND_AMO   = 2'd3;

  // ---------------------------------------------------------------- reset
  // Reset is asserted in the first cycle only.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_ni = started;

  // ---------------------------------------------------------------- design
  logic [3:0]  ld_gnt;
  logic [3:0]  st_gnt;
  logic [1:0]  st_held;
  logic [1:0]  dma_gnt;
  logic [2:0]  wr_valid;
  logic [2:0]  wr_last;
  logic [7:0]  bank_req;
  logic [7:0]  bank_rmw;

  crw_bxb dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .ld_valid    (ld_valid),
      .ld_waddr    (ld_waddr),
      .ld_gnt      (ld_gnt),
      .ld_rvalid   (),
      .ld_rdata    (),
      .st_valid    (st_valid),
      .st_atom     (st_atom),
      .st_dwaddr   (st_dwaddr),
      .st_wdata    (st_wdata),
      .st_wmask    (st_wmask),
      .st_kind     (st_kind),
      .st_func     (st_func),
      .st_full     (st_full),
      .st_gnt      (st_gnt),
      .st_held     (st_held),
      .st_rvalid   (),
      .st_rdata    (),
      .dma_valid   (dma_valid),
      .dma_we      (dma_we),
      .dma_dwaddr  (dma_dwaddr),
      .dma_wdata   (dma_wdata),
      .dma_wstrb   (dma_wstrb),
      .dma_gnt     (dma_gnt),
      .dma_rvalid  (),
      .dma_rdata   (),
      .sc_ok       (sc_ok),
      .guard_valid (guard_valid),
      .guard_dwaddr(guard_dwaddr),
      .lr_gnt      (),
      .sc_gnt      (),
      .wr_valid    (wr_valid),
      .wr_dwaddr   (),
      .wr_gnt      (),
      .wr_last     (wr_last),
      .bank_req    (bank_req),
      .bank_we     (),
      .bank_rmw    (bank_rmw),
      .bank_row    (),
      .bank_wdata  (),
      .bank_wmask  (),
      .bank_func   (),
      .bank_rdata  (bank_rdata)
  );

  // ==========================================================================
  // Requests and grants seen per bank
  // ==========================================================================

  logic [1:0] held;
  logic       dma_held;
  logic [2:0] offer      [0:7];
  logic [2:0] granted    [0:7];
  logic [1:0] ld_offer   [0:7];
  logic [1:0] ld_granted [0:7];
  logic [1:0] st_offer   [0:7];
  logic [1:0] st_granted [0:7];
  logic [1:0] amo_granted[0:7];
  logic [2:0] grants     [0:7];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      held[h] = st_kind[h*2+:2] != KIND_LR && guard_valid[1-h] &&
                guard_dwaddr[(1-h)*14+:14] == st_dwaddr[h*14+:14];
    end
    dma_held = dma_we && ((guard_valid[0] && guard_dwaddr[13:0] == dma_dwaddr) ||
                          (guard_valid[1] && guard_dwaddr[27:14] == dma_dwaddr));

    for (int b = 0; b < 8; b++) begin
      grants[b] = 3'd0;
      for (int h = 0; h < 2; h++) begin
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
        st_offer[b][h]    = st_valid[h*2+b%2] && !held[h] && st_dwaddr[h*14+:2] == 2'(b / 2);
        st_granted[b][h]  = st_gnt[h*2+b%2] && st_dwaddr[h*14+:2] == 2'(b / 2);
        amo_granted[b][h] = st_granted[b][h] && st_kind[h*2+:2] == KIND_AMO;
        grants[b]         = grants[b] + 3'(st_granted[b][h]);
        offer[b][h]       = ld_offer[b][h] || st_offer[b][h];
        granted[b][h]     = ld_granted[b][h] || st_granted[b][h];
      end
      offer[b][2]   = dma_valid[b%2] && !dma_held && dma_dwaddr[1:0] == 2'(b / 2);
      granted[b][2] = dma_gnt[b%2] && dma_dwaddr[1:0] == 2'(b / 2);
      grants[b]     = grants[b] + 3'(granted[b][2]);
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

  // ==========================================================================
  // Tracking state
  // ==========================================================================

  // ---------------------------------------------------------------- RMW cycle
  logic [7:0] rmw_cycle_q;

  // ---------------------------------------------------------------- grants to others while waiting
  logic [1:0] agent_count_q [0:7][0:2];
  logic [2:0] ld_count_q    [0:3];
  logic [2:0] st_count_q    [0:3];

  logic [3:0] st_waiting_q;

  function automatic logic [2:0] sat_add(input logic [2:0] count, input logic [2:0] more);
    logic [3:0] sum;
    sum = count + more;
    return sum > 4'd7 ? 3'd7 : sum[2:0];
  endfunction

  // ---------------------------------------------------------------- drain half that gave way
  logic [7:0] gave_way_q    [0:1];

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rmw_cycle_q <= '0;
      for (int b = 0; b < 8; b++) begin
        for (int a = 0; a < 3; a++) agent_count_q[b][a] <= '0;
      end
      for (int i = 0; i < 4; i++) begin
        ld_count_q[i] <= '0;
        st_count_q[i] <= '0;
      end
      gave_way_q[0] <= '0;
      gave_way_q[1] <= '0;
      st_waiting_q  <= '0;
    end else begin
      for (int b = 0; b < 8; b++) begin
        rmw_cycle_q[b] <= |amo_granted[b];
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
        end
      end

      for (int i = 0; i < 4; i++) begin
        st_waiting_q[i] <= st_offer[{st_dwaddr[(i/2)*14+:2], 1'(i % 2)}][i/2] && !st_gnt[i];
      end

      for (int i = 0; i < 4; i++) begin
        logic [2:0] ld_bank;
        logic [2:0] st_bank;
        ld_bank = ld_waddr[i*15+:3];
        st_bank = {st_dwaddr[(i/2)*14+:2], 1'(i % 2)};
        // a count runs while the same request waits and restarts with a new one
        if (!ld_valid[i] || ld_gnt[i]) begin
          ld_count_q[i] <= 3'd0;
        end else begin
          ld_count_q[i] <= sat_add(ld_wait_q[i] && ld_waddr[i*15+:15] == ld_waddr_q[i*15+:15]
                                   ? ld_count_q[i] : 3'd0, grants[ld_bank]);
        end
        if (!st_offer[st_bank][i/2] || st_gnt[i]) begin
          st_count_q[i] <= 3'd0;
        end else begin
          st_count_q[i] <= sat_add(st_waiting_q[i] && st_dwaddr[(i/2)*14+:14] ==
                                   st_dwaddr_q[(i/2)*14+:14] &&
                                   st_kind[(i/2)*2+:2] == st_kind_q[(i/2)*2+:2]
                                   ? st_count_q[i] : 3'd0, grants[st_bank]);
        end
      end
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
    end
  end

  for (genvar b = 0; b < 8; b++) begin : g_bank
    always_comb begin
      if (rst_ni) begin
        // ---------------------------------------------------------------- one grant per bank
        a_one_grant:  assert (grants[b] <= 3'd1);

        // ---------------------------------------------------------------- RMW write cycle
        a_rmw_quiet:  assert (!(rmw_cycle_q[b] && (grants[b] != 3'd0 || bank_req[b])));

        // ---------------------------------------------------------------- agent fairness
        a_fair_hart0: assert (agent_count_q[b][0] <= 2'd2);
        a_fair_hart1: assert (agent_count_q[b][1] <= 2'd2);
        a_fair_dma:   assert (agent_count_q[b][2] <= 2'd2);
      end
    end

    for (genvar h = 0; h < 2; h++) begin : g_hart
      always_comb begin
        if (rst_ni) begin
          // ---------------------------------------------------------------- own load and drain
          a_gave_way:   assert (!(gave_way_q[h][b] && st_offer[b][h] && ld_granted[b][h]));
          a_load_first: assert (!(!gave_way_q[h][b] && !st_full[h] && ld_offer[b][h] &&
                                  st_granted[b][h]));
          a_full_first: assert (!(st_full[h] && st_offer[b][h] && ld_granted[b][h]));
        end
      end
    end
  end

  // ---------------------------------------------------------------- lane progress
  for (genvar i = 0; i < 4; i++) begin : g_lane
    always_comb begin
      if (rst_ni) begin
        a_ld_bound: assert (ld_count_q[i] <= 3'd5);
        a_st_bound: assert (st_count_q[i] <= 3'd5);
      end
    end
  end

endmodule
