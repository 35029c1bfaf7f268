// ============================================================================
// crw_amo_formal.sv : Proof harness for reservations and guards
// ============================================================================

module crw_amo_formal (
    input logic         clk,
    input logic [3:0]   st_valid,
    input logic [1:0]   st_atom,
    input logic [3:0]   st_kind,
    input logic [27:0]  st_dwaddr,
    input logic [1:0]   lr_gnt,
    input logic [1:0]   sc_gnt,
    input logic [2:0]   wr_valid,
    input logic [13:0]  dma_dwaddr,
    input logic [2:0]   wr_gnt,
    input logic [2:0]   wr_last,
    input logic [1:0]   lr_ue,
    input logic [1:0]   wr2_gnt,
    input logic [27:0]  wr2_dwaddr
);

  localparam logic [1:0] KIND_STORE = 2'd0;
  localparam logic [1:0] KIND_LR    = 2'd1;
  localparam logic [1:0] KIND_SC    = 2'd2;

  // ---------------------------------------------------------------- reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_ni = started;

  // ---------------------------------------------------------------- design
  // The crossbar presents the store-lane address of each hart as its write
  // address, so the harness does the same.
  wire [41:0] wr_dwaddr = {dma_dwaddr, st_dwaddr};
  logic [1:0]  sc_ok;
  logic [1:0]  guard_valid;
  logic [27:0] guard_dwaddr;

  crw_amo dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .st_valid    (st_valid),
      .st_kind     (st_kind),
      .st_dwaddr   (st_dwaddr),
      .sc_ok       (sc_ok),
      .lr_gnt      (lr_gnt),
      .sc_gnt      (sc_gnt),
      .wr_valid    (wr_valid),
      .wr_dwaddr   (wr_dwaddr),
      .wr_gnt      (wr_gnt),
      .wr_last     (wr_last),
      .wr2_gnt     (wr2_gnt),
      .wr2_dwaddr  (wr2_dwaddr),
      .lr_ue       (lr_ue),
      .guard_valid (guard_valid),
      .guard_dwaddr(guard_dwaddr)
  );

  // ==========================================================================
  // Crossbar behaviour assumed
  // ==========================================================================

  logic [1:0] lane_busy;
  logic [1:0] lane_lr;
  logic [1:0] lane_sc;
  logic [2:0] wr_held;
  logic [1:0] wr2_held;
  logic [2:0] wrote;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      lane_busy[h] = |st_valid[h*2+:2];
      lane_lr[h]   = st_kind[h*2+:2] == KIND_LR;
      lane_sc[h]   = st_kind[h*2+:2] == KIND_SC;
    end
    for (int a = 0; a < 3; a++) begin
      wr_held[a] = 1'b0;
      for (int g = 0; g < 2; g++) begin
        if (g != a && guard_valid[g] && guard_dwaddr[g*14+:14] == wr_dwaddr[a*14+:14]) begin
          wr_held[a] = 1'b1;
        end
      end
    end
    for (int h = 0; h < 2; h++) begin
      wr2_held[h] = guard_valid[1-h] && guard_dwaddr[(1-h)*14+:14] == wr2_dwaddr[h*14+:14];
    end
    // a failed SC is granted its slot but writes nothing
    wrote = wr_gnt;
    for (int h = 0; h < 2; h++) begin
      wrote[h] = wr_gnt[h] && !(lane_sc[h] && !sc_ok[h]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int h = 0; h < 2; h++) begin
        assume (!lr_gnt[h] || (lane_busy[h] && lane_lr[h]));
        assume (!sc_gnt[h] || (lane_busy[h] && lane_sc[h]));
        // a ready SC or AMO is a write also while it is held off the lane
        assume (wr_valid[h] == ((lane_busy[h] || st_atom[h]) && !lane_lr[h]));
        assume (!st_atom[h] || st_kind[h*2+:2] != KIND_STORE);
        assume (!(lane_busy[h] && st_kind[h*2+:2] != KIND_STORE) || st_atom[h]);
        assume (!(wr_gnt[h] && (lr_gnt[h] || (sc_gnt[h] && !sc_ok[h]))));
        assume (!(sc_gnt[h] && sc_ok[h]) || wr_gnt[h]);
        // an atomic uses one half of the lane
        assume (!(lane_busy[h] && !(lane_sc[h] || lane_lr[h]) && st_kind[h*2+:2] != 2'd0 &&
                  st_valid[h*2+:2] == 2'b11));
      end
      for (int a = 0; a < 3; a++) begin
        assume (!wr_gnt[a] || (wr_valid[a] && !wr_held[a]));
      end
      // the second store of a pair is a plain store behind a plain store
      // head, to any 64-bit word that no guard of the other hart holds, the
      // head's own word included. The crossbar writes it only with the last
      // half of the head, but the proof leaves the head's grant free, so a
      // second write must end the guard and break the reservation alone.
      for (int h = 0; h < 2; h++) begin
        assume (!wr2_gnt[h] || (lane_busy[h] && st_kind[h*2+:2] == KIND_STORE && !wr2_held[h]));
      end
      // wr_last is left free, so the record must end at any last grant the
      // crossbar reports. The crossbar proof checks what it reports.
    end
  end

  // ==========================================================================
  // Reference reservations, guard age and claims
  // ==========================================================================

  logic [1:0]  resv_valid_q;
  logic [27:0] resv_dwaddr_q;
  logic [6:0]  guard_age_q [0:1];

  // ---------------------------------------------------------------- held writes still waiting
  // A write held by a guard waits from then on while it is presented at the
  // same granule, up to the grant of its last word.
  logic [2:0]  held_wait_q;
  logic [41:0] held_dwaddr_q;
  logic [1:0]  guard_stays;
  logic [1:0]  lr_blocked;
  logic [1:0]  lr_blocked_q;
  logic [1:0]  lr_free_q;
  logic        lr_tie_free_q;
  logic [27:0] lr_dwaddr_q;

  always_comb begin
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

  // ---------------------------------------------------------------- claims and turn
  // The arming and the claim follow the rules, with the turn kept here.
  logic [1:0]  claim_q;
  logic [27:0] claim_dwaddr_q;
  logic [7:0]  claim_age_q [0:1];
  logic        turn_q;
  logic [1:0]  claim_blocked;
  logic [1:0]  claim_own;
  logic [1:0]  lr_eligible;
  logic [1:0]  lr_arm;
  logic [1:0]  claim_take;
  logic [1:0]  claim_end;
  logic        lr_tie;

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

  // ---------------------------------------------------------------- LR answered with a UE
  logic [1:0] lr_ue_alone_q;

  // ---------------------------------------------------------------- second write of the hart
  logic [1:0] second_alone_q;

  // ---------------------------------------------------------------- LR against the claims
  logic [1:0] lr_q;
  logic [1:0] claim_take_q;
  logic [1:0] claim_blocked_q;
  logic [1:0] claim_free_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      held_wait_q   <= '0;
      lr_blocked_q  <= '0;
      lr_free_q     <= '0;
      lr_tie_free_q <= 1'b0;
      lr_ue_alone_q <= '0;
      second_alone_q <= '0;
      lr_q          <= '0;
      claim_take_q  <= '0;
      claim_blocked_q <= '0;
      claim_free_q  <= '0;
    end else begin
      lr_ue_alone_q <= lr_ue & ~lr_gnt;
      second_alone_q <= wr2_gnt & ~lr_gnt;
      for (int a = 0; a < 3; a++) begin
        held_wait_q[a] <= wr_valid[a] && !wr_last[a] &&
                          (wr_held[a] || (held_wait_q[a] &&
                                          held_dwaddr_q[a*14+:14] == wr_dwaddr[a*14+:14]));
      end
      lr_blocked_q  <= lr_gnt & lr_blocked;
      lr_free_q     <= lr_same ? 2'b00 : lr_gnt & ~lr_blocked & ~claim_blocked;
      lr_tie_free_q <= lr_same && lr_blocked == 2'b00;
      lr_q          <= lr_gnt;
      claim_take_q  <= claim_take;
      claim_blocked_q <= lr_gnt & claim_blocked;
      claim_free_q  <= lr_gnt & claim_own & ~lr_blocked;
    end
    held_dwaddr_q <= wr_dwaddr;
    lr_dwaddr_q   <= st_dwaddr;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      resv_valid_q  <= '0;
      resv_dwaddr_q <= '0;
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
        // a write performed with the LR is ordered before it, both writes
        // of a pair of the other hart included
        for (int a = 0; a < 3; a++) begin
          if (a != h && wrote[a] && wr_dwaddr[a*14+:14] == dwaddr) begin
            valid = 1'b0;
          end
        end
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
        resv_valid_q[h]          <= valid;
        resv_dwaddr_q[h*14+:14]  <= dwaddr;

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
        if (lr_gnt[h] || !dut.claim_on_q[h]) begin
          claim_age_q[h] <= 8'd0;
        end else if (claim_age_q[h] != 8'd255) begin
          claim_age_q[h] <= claim_age_q[h] + 8'd1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // ---------------------------------------------------------------- one guard per granule
      a_one_guard: assert (!(guard_valid == 2'b11 && guard_dwaddr[13:0] == guard_dwaddr[27:14]));

      // ---------------------------------------------------------------- one of two same-cycle LRs arms
      a_arm_tie:   assert (!lr_tie_free_q ||
                           (guard_valid[0] != guard_valid[1] &&
                            guard_dwaddr[(guard_valid[1] ? 14 : 0)+:14] == lr_dwaddr_q[13:0]));

      // ---------------------------------------------------------------- one claim per granule
      a_one_claim: assert (!(dut.claim_on_q == 2'b11 &&
                             dut.claim_dwaddr_q[13:0] == dut.claim_dwaddr_q[27:14]));

      // ---------------------------------------------------------------- induction helper
      a_turn_state: assert (turn_q == dut.turn_q);
    end
  end

  for (genvar a = 0; a < 3; a++) begin : g_agent
    always_comb begin
      if (rst_ni) begin
        // ---------------------------------------------------------------- induction helper
        a_held_state: assert (!held_wait_q[a] ||
                              (dut.wait_q[a] && !dut.wait_last_q[a] &&
                               dut.wait_dwaddr_q[a*14+:14] == held_dwaddr_q[a*14+:14]));

        // ---------------------------------------------------------------- wait record ends with the write
        a_wait_ends:  assert (!(dut.wait_q[a] && !dut.wait_last_q[a]) ||
                              (held_wait_q[a] && dut.wait_dwaddr_q[a*14+:14] == held_dwaddr_q[a*14+:14]));
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_hart
    always_comb begin
      if (rst_ni) begin
        // ---------------------------------------------------------------- guard length
        a_guard_ends: assert (!guard_valid[h] || guard_age_q[h] <= 7'd63);

        // ---------------------------------------------------------------- no guard over a held write
        a_no_arm_held: assert (!(lr_blocked_q[h] && guard_valid[h]));

        // ---------------------------------------------------------------- guard armed when nothing waits
        a_arm_free:    assert (!lr_free_q[h] ||
                               (guard_valid[h] && guard_dwaddr[h*14+:14] == lr_dwaddr_q[h*14+:14]));

        // ---------------------------------------------------------------- no guard against the other claim
        a_no_arm_claimed: assert (!(claim_blocked_q[h] && guard_valid[h]));

        // ---------------------------------------------------------------- claim holder arms when free
        a_arm_claim:   assert (!claim_free_q[h] ||
                               (guard_valid[h] && guard_dwaddr[h*14+:14] == lr_dwaddr_q[h*14+:14]));

        // ---------------------------------------------------------------- claim taken by the rule
        a_claim_take:  assert (!lr_q[h] ||
                               (dut.claim_on_q[h] == claim_take_q[h] &&
                                (!claim_take_q[h] ||
                                 dut.claim_dwaddr_q[h*14+:14] == lr_dwaddr_q[h*14+:14])));

        // ---------------------------------------------------------------- claim length
        a_claim_ends:  assert (!dut.claim_on_q[h] || claim_age_q[h] <= 8'd127);

        // ---------------------------------------------------------------- SC success
        a_sc_reserved: assert (!sc_ok[h] ||
                               (resv_valid_q[h] &&
                                resv_dwaddr_q[h*14+:14] == st_dwaddr[h*14+:14]));
        a_sc_exact:    assert (sc_ok[h] ==
                               (lane_busy[h] && lane_sc[h] && resv_valid_q[h] &&
                                resv_dwaddr_q[h*14+:14] == st_dwaddr[h*14+:14]));

        // ---------------------------------------------------------------- LR answered with a UE
        // The reservation and the guard end in the response cycle, unless an
        // LR of the hart is granted in that cycle.
        a_lr_ue_resv:  assert (!lr_ue_alone_q[h] || !dut.resv_valid_q[h]);
        a_lr_ue_guard: assert (!lr_ue_alone_q[h] || !guard_valid[h]);

        // ---------------------------------------------------------------- a second write ends the guard
        a_second_end:  assert (!second_alone_q[h] || !guard_valid[h]);

        // ---------------------------------------------------------------- induction helpers
        a_resv_state:  assert (resv_valid_q[h] == dut.resv_valid_q[h] &&
                               (!resv_valid_q[h] ||
                                resv_dwaddr_q[h*14+:14] == dut.resv_dwaddr_q[h*14+:14]));
        a_guard_count: assert (!guard_valid[h] ||
                               guard_age_q[h] + dut.guard_count_q[h*7+:7] == 7'd63);
        a_claim_state: assert (claim_q[h] == dut.claim_on_q[h] &&
                               (!claim_q[h] ||
                                claim_dwaddr_q[h*14+:14] == dut.claim_dwaddr_q[h*14+:14]));
        a_claim_count: assert (!dut.claim_on_q[h] ||
                               {1'b0, claim_age_q[h]} + {1'b0, dut.claim_count_q[h*8+:8]} == 9'd127);
      end
    end
  end

endmodule
