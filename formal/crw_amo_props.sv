// ============================================================================
// crw_amo_props.sv : Proved reservation and guard properties for simulation
// ============================================================================

module crw_amo_props (
    input logic        clk,
    input logic        rst_ni,
    input logic [3:0]  st_valid,
    input logic [3:0]  st_kind,
    input logic [27:0] st_dwaddr,
    input logic [1:0]  sc_ok,
    input logic [1:0]  lr_gnt,
    input logic [1:0]  sc_gnt,
    input logic [2:0]  wr_valid,
    input logic [41:0] wr_dwaddr,
    input logic [2:0]  wr_gnt,
    input logic [2:0]  wr_last,
    input logic [1:0]  wr2_gnt,
    input logic [27:0] wr2_dwaddr,
    input logic [1:0]  lr_ue,
    input logic [1:0]  guard_valid,
    input logic [27:0] guard_dwaddr,
    input logic [2:0]  wait_q,
    input logic [2:0]  wait_last_q,
    input logic [41:0] wait_dwaddr_q,
    input logic [1:0]  dut_resv_valid,
    input logic [1:0]  dut_claim_on,
    input logic [27:0] dut_claim_dwaddr
);

  `include "crw_chk_reset.svh"

  localparam logic [1:0] KIND_SC = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  // The synchronized reset is unknown until the clock has run, so only a
  // released reset enables the assertions.
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------- writes that change memory
  logic [1:0] lane_busy;
  logic [1:0] lane_sc;
  logic [2:0] wrote;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      lane_busy[h] = |st_valid[h*2+:2];
      lane_sc[h]   = st_kind[h*2+:2] == KIND_SC;
    end
    wrote = wr_gnt;
    for (int h = 0; h < 2; h++) begin
      wrote[h] = wr_gnt[h] && !(lane_sc[h] && !sc_ok[h]);
    end
  end

  // ---------------------------------------------------------------- reference reservations and claims
  // A write performed in the cycle of an LR to the granule is ordered before
  // the LR.
  logic [1:0]  resv_valid_q;
  logic [27:0] resv_dwaddr_q;
  logic [6:0]  guard_age_q [0:1];
  logic [1:0]  claim_q;
  logic [27:0] claim_dwaddr_q;
  logic [7:0]  claim_age_q [0:1];
  logic        turn_q;
  logic [1:0]  claim_take;
  logic [1:0]  claim_end;
  logic        lr_tie;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q   <= '0;
      resv_dwaddr_q  <= '0;
      guard_age_q[0] <= '0;
      guard_age_q[1] <= '0;
      claim_q        <= '0;
      claim_dwaddr_q <= '0;
      claim_age_q[0] <= '0;
      claim_age_q[1] <= '0;
      turn_q         <= 1'b0;
    end else begin
      if (lr_tie) begin
        turn_q <= !turn_q;
      end
      for (int h = 0; h < 2; h++) begin
        logic        valid;
        logic [13:0] dwaddr;
        valid  = resv_valid_q[h];
        dwaddr = resv_dwaddr_q[h*14+:14];
        for (int a = 0; a < 3; a++) begin
          if (a != h && wrote[a] && wr_dwaddr[a*14+:14] == dwaddr) begin
            valid = 1'b0;
          end
        end
        // the second write of a pair counts like the head write
        for (int g = 0; g < 2; g++) begin
          if (g != h && wr2_gnt[g] && wr2_dwaddr[g*14+:14] == dwaddr) begin
            valid = 1'b0;
          end
        end
        // an LR answering with a UE ends the reservation of its hart
        if (lr_ue[h]) begin
          valid = 1'b0;
        end
        if (lr_gnt[h]) begin
          valid  = 1'b1;
          dwaddr = st_dwaddr[h*14+:14];
        end
        if (sc_gnt[h]) begin
          valid = 1'b0;
        end
        resv_valid_q[h]         <= valid;
        resv_dwaddr_q[h*14+:14] <= dwaddr;

        if (lr_gnt[h] || !guard_valid[h]) begin
          guard_age_q[h] <= 7'd0;
        end else if (guard_age_q[h] != 7'd127) begin
          guard_age_q[h] <= guard_age_q[h] + 7'd1;
        end

        if (claim_take[h]) begin
          claim_q[h]               <= 1'b1;
          claim_dwaddr_q[h*14+:14] <= st_dwaddr[h*14+:14];
        end else if (claim_end[h]) begin
          claim_q[h] <= 1'b0;
        end

        // counted over the claim the design holds
        if (lr_gnt[h] || !dut_claim_on[h]) begin
          claim_age_q[h] <= 8'd0;
        end else if (claim_age_q[h] != 8'd255) begin
          claim_age_q[h] <= claim_age_q[h] + 8'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- held writes still waiting
  // A write held by a guard waits from then on while it is presented at the
  // same granule, up to the grant of its last word.
  logic [2:0]  wr_held;
  logic [2:0]  held_wait_q;
  logic [41:0] held_dwaddr_q;
  logic [1:0]  guard_stays;
  logic [1:0]  lr_blocked;

  always_comb begin
    for (int a = 0; a < 3; a++) begin
      wr_held[a] = 1'b0;
      for (int g = 0; g < 2; g++) begin
        if (g != a && guard_valid[g] && guard_dwaddr[g*14+:14] == wr_dwaddr[a*14+:14]) begin
          wr_held[a] = 1'b1;
        end
      end
    end
    for (int g = 0; g < 2; g++) begin
      guard_stays[g] = guard_valid[g] &&
                       !(sc_gnt[g] || lr_gnt[g] || wr_gnt[g] || wr2_gnt[g] || lr_ue[g] ||
                         guard_age_q[g] == 7'd63);
    end
    for (int h = 0; h < 2; h++) begin
      lr_blocked[h] = 1'b0;
      for (int a = 0; a < 3; a++) begin
        if (wr_valid[a] && wr_dwaddr[a*14+:14] == st_dwaddr[h*14+:14] &&
            (wr_held[a] || (held_wait_q[a] && held_dwaddr_q[a*14+:14] == wr_dwaddr[a*14+:14]))) begin
          lr_blocked[h] = 1'b1;
        end
      end
      for (int g = 0; g < 2; g++) begin
        if (guard_stays[g] && guard_dwaddr[g*14+:14] == st_dwaddr[h*14+:14]) begin
          lr_blocked[h] = 1'b1;
        end
      end
    end
  end

  wire lr_same = lr_gnt == 2'b11 && st_dwaddr[13:0] == st_dwaddr[27:14];

  // ---------------------------------------------------------------- arming and claims by the rules
  logic [1:0] claim_blocked;
  logic [1:0] claim_own;
  logic [1:0] lr_eligible;
  logic [1:0] lr_arm;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      claim_blocked[h] = claim_q[1-h] && claim_dwaddr_q[(1-h)*14+:14] == st_dwaddr[h*14+:14];
      claim_own[h]     = claim_q[h] && claim_dwaddr_q[h*14+:14] == st_dwaddr[h*14+:14];
      lr_eligible[h]   = lr_gnt[h] && !lr_blocked[h] && !claim_blocked[h];
    end
    lr_tie = lr_same && lr_eligible == 2'b11;
    for (int h = 0; h < 2; h++) begin
      lr_arm[h] = lr_eligible[h] && !(lr_tie && turn_q != h[0]);
    end
    for (int h = 0; h < 2; h++) begin
      claim_take[h] = lr_gnt[h] && !lr_arm[h] && !claim_blocked[h] &&
                      !(lr_same && !lr_arm[1-h] && !claim_blocked[1-h] && turn_q != h[0]);
      claim_end[h]  = claim_q[h] &&
                      (lr_gnt[h] || (wr_gnt[h] && !lane_sc[h]) || wr2_gnt[h] ||
                       claim_age_q[h] == 8'd127);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_wait_q <= '0;
    end else begin
      for (int a = 0; a < 3; a++) begin
        held_wait_q[a] <= wr_valid[a] && !wr_last[a] &&
                          (wr_held[a] || (held_wait_q[a] &&
                                          held_dwaddr_q[a*14+:14] == wr_dwaddr[a*14+:14]));
      end
    end
  end

  always_ff @(posedge clk) held_dwaddr_q <= wr_dwaddr;

  // ---------------------------------------------------------------- properties
  p_one_guard: assert property (!(guard_valid == 2'b11 &&
                                  guard_dwaddr[13:0] == guard_dwaddr[27:14]));
  p_arm_tie:   assert property (lr_same && lr_blocked == 2'b00
                                |=> guard_valid[0] != guard_valid[1] &&
                                    guard_dwaddr[(guard_valid[1] ? 14 : 0)+:14] ==
                                    $past(st_dwaddr[13:0]));
  p_one_claim: assert property (!(dut_claim_on == 2'b11 &&
                                  dut_claim_dwaddr[13:0] == dut_claim_dwaddr[27:14]));

  for (genvar a = 0; a < 3; a++) begin : g_agent
    p_wait_ends: assert property (wait_q[a] && !wait_last_q[a]
                                  |-> held_wait_q[a] &&
                                      wait_dwaddr_q[a*14+:14] == held_dwaddr_q[a*14+:14]);
  end

  for (genvar h = 0; h < 2; h++) begin : g_hart
    p_guard_ends:  assert property (guard_valid[h] |-> guard_age_q[h] <= 7'd63);
    p_no_arm_held: assert property (lr_gnt[h] && lr_blocked[h] |=> !guard_valid[h]);
    p_arm_free:    assert property (lr_gnt[h] && !lr_blocked[h] && !claim_blocked[h] && !lr_same
                                    |=> guard_valid[h] &&
                                        guard_dwaddr[h*14+:14] == $past(st_dwaddr[h*14+:14]));
    p_no_arm_claimed: assert property (lr_gnt[h] && claim_blocked[h] |=> !guard_valid[h]);
    p_arm_claim:   assert property (lr_gnt[h] && claim_own[h] && !lr_blocked[h]
                                    |=> guard_valid[h] &&
                                        guard_dwaddr[h*14+:14] == $past(st_dwaddr[h*14+:14]));
    p_claim_take:  assert property (lr_gnt[h]
                                    |=> dut_claim_on[h] == $past(claim_take[h]) &&
                                        (!dut_claim_on[h] ||
                                         dut_claim_dwaddr[h*14+:14] == $past(st_dwaddr[h*14+:14])));
    p_claim_state: assert property (dut_claim_on[h] == claim_q[h] &&
                                    (!claim_q[h] ||
                                     dut_claim_dwaddr[h*14+:14] == claim_dwaddr_q[h*14+:14]));
    p_claim_ends:  assert property (dut_claim_on[h] |-> claim_age_q[h] <= 8'd127);
    p_sc_reserved: assert property (sc_ok[h] |-> resv_valid_q[h] &&
                                    resv_dwaddr_q[h*14+:14] == st_dwaddr[h*14+:14]);
    p_end_second:  assert property (wr2_gnt[h] && !lr_gnt[h] |=> !guard_valid[h]);
    p_lr_ue_resv:  assert property (lr_ue[h] && !lr_gnt[h] |=> !dut_resv_valid[h]);
    p_lr_ue_guard: assert property (lr_ue[h] && !lr_gnt[h] |=> !guard_valid[h]);
    p_sc_exact:    assert property (sc_ok[h] == (lane_busy[h] && lane_sc[h] && resv_valid_q[h] &&
                                                 resv_dwaddr_q[h*14+:14] == st_dwaddr[h*14+:14]));
  end

endmodule

bind crw_amo crw_amo_props u_amo_props (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .st_valid        (st_valid),
    .st_kind         (st_kind),
    .st_dwaddr       (st_dwaddr),
    .sc_ok           (sc_ok),
    .lr_gnt          (lr_gnt),
    .sc_gnt          (sc_gnt),
    .wr_valid        (wr_valid),
    .wr_dwaddr       (wr_dwaddr),
    .wr_gnt          (wr_gnt),
    .wr_last         (wr_last),
    .wr2_gnt         (wr2_gnt),
    .wr2_dwaddr      (wr2_dwaddr),
    .lr_ue           (lr_ue),
    .guard_valid     (guard_valid),
    .guard_dwaddr    (guard_dwaddr),
    .wait_q          (wait_q),
    .wait_last_q     (wait_last_q),
    .wait_dwaddr_q   (wait_dwaddr_q),
    .dut_resv_valid  (resv_valid_q),
    .dut_claim_on    (claim_on_q),
    .dut_claim_dwaddr(claim_dwaddr_q)
);
