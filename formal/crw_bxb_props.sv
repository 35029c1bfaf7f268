// ============================================================================
// crw_bxb_props.sv : Proved crossbar properties for simulation
// ============================================================================

module crw_bxb_props (
    input logic        clk,
    input logic        rst_ni,
    input logic [3:0]  ld_valid,
    input logic [59:0] ld_waddr,
    input logic [3:0]  ld_gnt,
    input logic [3:0]  st_valid,
    input logic [1:0]  st_atom,
    input logic [27:0] st_dwaddr,
    input logic [3:0]  st_kind,
    input logic [1:0]  st_full,
    input logic [3:0]  st_gnt,
    input logic [1:0]  dma_valid,
    input logic        dma_we,
    input logic [13:0] dma_dwaddr,
    input logic [1:0]  dma_gnt,
    input logic [1:0]  guard_valid,
    input logic [27:0] guard_dwaddr,
    input logic [2:0]  wr_valid,
    input logic [2:0]  wr_last,
    input logic [7:0]  bank_req
);

  `include "crw_chk_reset.svh"

  localparam logic [1:0] KIND_LR  = 2'd1;
  localparam logic [1:0] KIND_AMO = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  // The synchronized reset is unknown until the clock has run, so only a
  // released reset enables the assertions.
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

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
  logic [7:0] amo_granted;
  logic [2:0] grants     [0:7];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      held[h] = st_kind[h*2+:2] != KIND_LR && guard_valid[1-h] &&
                guard_dwaddr[(1-h)*14+:14] == st_dwaddr[h*14+:14];
    end
    dma_held = dma_we && ((guard_valid[0] && guard_dwaddr[13:0] == dma_dwaddr) ||
                          (guard_valid[1] && guard_dwaddr[27:14] == dma_dwaddr));

    for (int b = 0; b < 8; b++) begin
      grants[b]      = 3'd0;
      amo_granted[b] = 1'b0;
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
        st_offer[b][h]   = st_valid[h*2+b%2] && !held[h] && st_dwaddr[h*14+:2] == 2'(b / 2);
        st_granted[b][h] = st_gnt[h*2+b%2] && st_dwaddr[h*14+:2] == 2'(b / 2);
        if (st_granted[b][h] && st_kind[h*2+:2] == KIND_AMO) begin
          amo_granted[b] = 1'b1;
        end
        grants[b]     = grants[b] + 3'(st_granted[b][h]);
        offer[b][h]   = ld_offer[b][h] || st_offer[b][h];
        granted[b][h] = ld_granted[b][h] || st_granted[b][h];
      end
      offer[b][2]   = dma_valid[b%2] && !dma_held && dma_dwaddr[1:0] == 2'(b / 2);
      granted[b][2] = dma_gnt[b%2] && dma_dwaddr[1:0] == 2'(b / 2);
      grants[b]     = grants[b] + 3'(granted[b][2]);
    end
  end

  // ==========================================================================
  // Tracking state
  // ==========================================================================

  logic [7:0]  rmw_cycle_q;
  logic [1:0]  agent_count_q [0:7][0:2];
  logic [2:0]  ld_count_q    [0:3];
  logic [2:0]  st_count_q    [0:3];
  logic [3:0]  st_waiting_q;
  logic [3:0]  ld_waiting_q;
  logic [59:0] ld_waddr_q;
  logic [27:0] st_dwaddr_q;
  logic [3:0]  st_kind_q;
  logic [7:0]  gave_way_q    [0:1];

  function automatic logic [2:0] sat_add(input logic [2:0] count, input logic [2:0] more);
    logic [3:0] sum;
    sum = count + more;
    return sum > 4'd7 ? 3'd7 : sum[2:0];
  endfunction

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_cycle_q  <= '0;
      st_waiting_q <= '0;
      ld_waiting_q <= '0;
      ld_waddr_q   <= '0;
      st_dwaddr_q  <= '0;
      st_kind_q    <= '0;
      gave_way_q   <= '{default: '0};
      for (int b = 0; b < 8; b++) begin
        for (int a = 0; a < 3; a++) agent_count_q[b][a] <= '0;
      end
      for (int i = 0; i < 4; i++) begin
        ld_count_q[i] <= '0;
        st_count_q[i] <= '0;
      end
    end else begin
      rmw_cycle_q <= amo_granted;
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
        end
      end
      for (int i = 0; i < 4; i++) begin
        logic [2:0] ld_bank;
        logic [2:0] st_bank;
        ld_bank = ld_waddr[i*15+:3];
        st_bank = {st_dwaddr[(i/2)*14+:2], 1'(i % 2)};
        ld_waiting_q[i] <= ld_valid[i] && !ld_gnt[i];
        st_waiting_q[i] <= st_offer[st_bank][i/2] && !st_gnt[i];
        if (!ld_valid[i] || ld_gnt[i]) begin
          ld_count_q[i] <= 3'd0;
        end else begin
          ld_count_q[i] <= sat_add(ld_waiting_q[i] && ld_waddr[i*15+:15] == ld_waddr_q[i*15+:15]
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

  // ---------------------------------------------------------------- grants follow requests
  p_ld_presented:  assert property ((ld_gnt & ~ld_valid) == 4'b0000);
  p_st_presented:  assert property ((st_gnt & ~st_valid) == 4'b0000);
  p_dma_presented: assert property ((dma_gnt & ~dma_valid) == 2'b00);

  // ---------------------------------------------------------------- held writes
  p_st_held0:      assert property (held[0] |-> st_gnt[1:0] == 2'b00);
  p_st_held1:      assert property (held[1] |-> st_gnt[3:2] == 2'b00);
  p_dma_held:      assert property (dma_held |-> dma_gnt == 2'b00);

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

  for (genvar b = 0; b < 8; b++) begin : g_bank
    p_one_grant:   assert property (grants[b] <= 3'd1);
    p_rmw_quiet:   assert property (rmw_cycle_q[b] |-> grants[b] == 3'd0 && !bank_req[b]);
    p_fair_hart0:  assert property (agent_count_q[b][0] <= 2'd2);
    p_fair_hart1:  assert property (agent_count_q[b][1] <= 2'd2);
    p_fair_dma:    assert property (agent_count_q[b][2] <= 2'd2);

    for (genvar h = 0; h < 2; h++) begin : g_hart
      p_gave_way:   assert property (gave_way_q[h][b] && st_offer[b][h] |-> !ld_granted[b][h]);
      p_load_first: assert property (!gave_way_q[h][b] && !st_full[h] && ld_offer[b][h]
                                     |-> !st_granted[b][h]);
      p_full_first: assert property (st_full[h] && st_offer[b][h] |-> !ld_granted[b][h]);
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_lane
    p_ld_bound: assert property (ld_count_q[i] <= 3'd5);
    p_st_bound: assert property (st_count_q[i] <= 3'd5);
  end

endmodule

bind crw_bxb crw_bxb_props u_bxb_props (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .ld_valid    (ld_valid),
    .ld_waddr    (ld_waddr),
    .ld_gnt      (ld_gnt),
    .st_valid    (st_valid),
    .st_atom     (st_atom),
    .st_dwaddr   (st_dwaddr),
    .st_kind     (st_kind),
    .st_full     (st_full),
    .st_gnt      (st_gnt),
    .dma_valid   (dma_valid),
    .dma_we      (dma_we),
    .dma_dwaddr  (dma_dwaddr),
    .dma_gnt     (dma_gnt),
    .guard_valid (guard_valid),
    .guard_dwaddr(guard_dwaddr),
    .wr_valid    (wr_valid),
    .wr_last     (wr_last),
    .bank_req    (bank_req)
);
