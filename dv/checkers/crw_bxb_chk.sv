// ============================================================================
// crw_bxb_chk.sv : Bound assertions for the crossbar
// ============================================================================

module crw_bxb_chk (
    input logic         clk,
    input logic         rst_ni,
    input logic [3:0]   ld_valid,
    input logic [59:0]  ld_waddr,
    input logic [3:0]   ld_gnt,
    input logic [3:0]   ld_rvalid,
    input logic [3:0]   st_valid,
    input logic [27:0]  st_dwaddr,
    input logic [3:0]   st_kind,
    input logic [1:0]   st_full,
    input logic [3:0]   st_gnt,
    input logic [1:0]   st_held,
    input logic [1:0]   st_rvalid,
    input logic [1:0]   dma_valid,
    input logic         dma_we,
    input logic [13:0]  dma_dwaddr,
    input logic [1:0]   dma_gnt,
    input logic [1:0]   dma_rvalid,
    input logic [1:0]   sc_ok,
    input logic [1:0]   guard_valid,
    input logic [27:0]  guard_dwaddr,
    input logic [1:0]   lr_gnt,
    input logic [1:0]   sc_gnt,
    input logic [2:0]   wr_valid,
    input logic [2:0]   wr_gnt,
    input logic [7:0]   bank_req,
    input logic [7:0]   bank_we,
    input logic [7:0]   bank_rmw,
    input logic [1:0]   rr_ptr_q [0:7]
);

  `include "crw_chk_reset.svh"

  localparam logic [1:0] KIND_LR  = 2'd1;
  localparam logic [1:0] KIND_SC  = 2'd2;
  localparam logic [1:0] KIND_AMO = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  // The reset is sampled here only to disable the assertions.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------- requests and grants by bank
  // offer[b][a]: agent a has a request at bank b that is not held.
  // grant[b][a]: agent a was granted at bank b.
  logic [2:0] offer      [0:7];
  logic [2:0] grant      [0:7];
  logic [1:0] load_grant [0:7];
  logic [1:0] store_wait [0:7];
  logic       dma_held;

  always_comb begin
    dma_held = dma_we &&
               ((guard_valid[0] && guard_dwaddr[13:0] == dma_dwaddr) ||
                (guard_valid[1] && guard_dwaddr[27:14] == dma_dwaddr));

    for (int b = 0; b < 8; b++) begin
      offer[b]      = 3'b000;
      grant[b]      = 3'b000;
      load_grant[b] = 2'b00;
      store_wait[b] = 2'b00;
      for (int h = 0; h < 2; h++) begin
        for (int w = 0; w < 2; w++) begin
          if (ld_valid[h*2+w] && ld_waddr[(h*2+w)*15+:3] == 3'(b)) begin
            offer[b][h] = 1'b1;
          end
          if (ld_gnt[h*2+w] && ld_waddr[(h*2+w)*15+:3] == 3'(b)) begin
            grant[b][h]      = 1'b1;
            load_grant[b][h] = 1'b1;
          end
        end
        if (st_valid[h*2+b%2] && !st_held[h] && st_dwaddr[h*14+:2] == 2'(b / 2)) begin
          offer[b][h]      = 1'b1;
          store_wait[b][h] = !st_gnt[h*2+b%2];
        end
        if (st_gnt[h*2+b%2] && st_dwaddr[h*14+:2] == 2'(b / 2)) begin
          grant[b][h] = 1'b1;
        end
      end
      if (dma_valid[b%2] && !dma_held && dma_dwaddr[1:0] == 2'(b / 2)) begin
        offer[b][2] = 1'b1;
      end
      if (dma_gnt[b%2] && dma_dwaddr[1:0] == 2'(b / 2)) begin
        grant[b][2] = 1'b1;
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

  generate
    for (genvar h = 0; h < 2; h++) begin : g_hart
      a_st_held:   assert property (st_held[h] |-> st_gnt[h*2+:2] == 2'b00);
      a_lr_gnt:    assert property (lr_gnt[h] == (|st_gnt[h*2+:2] && st_kind[h*2+:2] == KIND_LR));
      a_sc_gnt:    assert property (sc_gnt[h] == (|st_gnt[h*2+:2] && st_kind[h*2+:2] == KIND_SC));
      a_sc_failed: assert property (sc_gnt[h] && !sc_ok[h] |-> !wr_gnt[h]);

      for (genvar w = 0; w < 2; w++) begin : g_word
        a_ld_return: assert property (ld_gnt[h*2+w] |-> ##2 ld_rvalid[h*2+w]);
        a_ld_cause:  assert property (ld_rvalid[h*2+w] |-> $past(ld_gnt[h*2+w], 2));
      end

      a_st_return: assert property (
          |st_gnt[h*2+:2] && st_kind[h*2+:2] inside {KIND_LR, KIND_AMO} |-> ##2 st_rvalid[h]);
      a_st_cause:  assert property (
          st_rvalid[h] |-> $past(|st_gnt[h*2+:2] && st_kind[h*2+:2] inside {KIND_LR, KIND_AMO}, 2));
    end

    for (genvar e = 0; e < 2; e++) begin : g_half
      a_dma_return: assert property (dma_gnt[e] && !dma_we |-> ##2 dma_rvalid[e]);
      a_dma_cause:  assert property (dma_rvalid[e] |-> $past(dma_gnt[e] && !dma_we, 2));
    end
  endgenerate

  // ---------------------------------------------------------------- bank rules
  logic [1:0] grants_to_others [0:7][0:2];
  logic [1:0] loads_past_store [0:7][0:1];

  // Round-robin pointer expected after each cycle: past the agent granted,
  // or unchanged without a grant.
  logic       rr_granted [0:7];
  logic [1:0] rr_next    [0:7];
  logic [1:0] rr_last    [0:7];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < 8; b++) begin
        for (int a = 0; a < 3; a++) begin
          grants_to_others[b][a] <= 2'd0;
        end
        for (int h = 0; h < 2; h++) begin
          loads_past_store[b][h] <= 2'd0;
        end
        rr_granted[b] <= 1'b0;
        rr_next[b]    <= 2'd0;
        rr_last[b]    <= 2'd0;
      end
    end else begin
      for (int b = 0; b < 8; b++) begin
        rr_granted[b] <= grant[b] != 3'b000;
        rr_next[b]    <= grant[b][2] ? 2'd0 : grant[b][1] ? 2'd2 : 2'd1;
        rr_last[b]    <= rr_ptr_q[b];
        for (int a = 0; a < 3; a++) begin
          if (!offer[b][a] || grant[b][a]) begin
            grants_to_others[b][a] <= 2'd0;
          end else if (grant[b] != 3'b000 && grants_to_others[b][a] != 2'd3) begin
            grants_to_others[b][a] <= grants_to_others[b][a] + 2'd1;
          end
        end
        for (int h = 0; h < 2; h++) begin
          if (!store_wait[b][h]) begin
            loads_past_store[b][h] <= 2'd0;
          end else if (load_grant[b][h] && loads_past_store[b][h] != 2'd3) begin
            loads_past_store[b][h] <= loads_past_store[b][h] + 2'd1;
          end
        end
      end
    end
  end

  generate
    for (genvar b = 0; b < 8; b++) begin : g_bank
      a_one_grant:  assert property ($countones(grant[b]) <= 1);
      a_req_grant:  assert property (bank_req[b] |-> grant[b] != 3'b000);
      a_rmw_slot:   assert property (bank_req[b] && bank_rmw[b] |=> grant[b] == 3'b000);
      a_rmw_no_we:  assert property (!(bank_rmw[b] && bank_we[b]));
      a_rr_legal:   assert property (rr_ptr_q[b] <= 2'd2);
      a_rr_moves:   assert property (rr_granted[b] |-> rr_ptr_q[b] == rr_next[b]);
      a_rr_keeps:   assert property (!rr_granted[b] |-> rr_ptr_q[b] == rr_last[b]);

      // Work-conserving: a bank with an offer and no RMW in progress grants.
      a_no_idle:    assert property (
          offer[b] != 3'b000 && !$past(bank_req[b] && bank_rmw[b]) |-> grant[b] != 3'b000);

      for (genvar a = 0; a < 3; a++) begin : g_agent
        a_fair: assert property (grants_to_others[b][a] <= 2'd2);
      end

      for (genvar h = 0; h < 2; h++) begin : g_own
        // A waiting store-lane half lets at most one own load pass it.
        a_give_way_once: assert property (loads_past_store[b][h] <= 2'd1);
        a_full_first:    assert property (
            st_full[h] && store_wait[b][h] |-> !load_grant[b][h]);

        c_give_way:      cover property (store_wait[b][h] && load_grant[b][h]);
      end

      c_three_way:  cover property (offer[b] == 3'b111);
      c_rmw_block:  cover property (bank_req[b] && bank_rmw[b] ##1 offer[b] != 3'b000);
    end
  endgenerate

  c_held_store: cover property (|st_held && |st_valid);
  c_held_dma:   cover property (dma_held && |dma_valid);

endmodule

bind crw_bxb crw_bxb_chk u_bxb_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .ld_valid    (ld_valid),
    .ld_waddr    (ld_waddr),
    .ld_gnt      (ld_gnt),
    .ld_rvalid   (ld_rvalid),
    .st_valid    (st_valid),
    .st_dwaddr   (st_dwaddr),
    .st_kind     (st_kind),
    .st_full     (st_full),
    .st_gnt      (st_gnt),
    .st_held     (st_held),
    .st_rvalid   (st_rvalid),
    .dma_valid   (dma_valid),
    .dma_we      (dma_we),
    .dma_dwaddr  (dma_dwaddr),
    .dma_gnt     (dma_gnt),
    .dma_rvalid  (dma_rvalid),
    .sc_ok       (sc_ok),
    .guard_valid (guard_valid),
    .guard_dwaddr(guard_dwaddr),
    .lr_gnt      (lr_gnt),
    .sc_gnt      (sc_gnt),
    .wr_valid    (wr_valid),
    .wr_gnt      (wr_gnt),
    .bank_req    (bank_req),
    .bank_we     (bank_we),
    .bank_rmw    (bank_rmw),
    .rr_ptr_q    (rr_ptr_q)
);
