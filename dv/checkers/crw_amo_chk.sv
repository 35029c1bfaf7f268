// ============================================================================
// crw_amo_chk.sv : Reservation and guard assertions
// ============================================================================

module crw_amo_chk (
    clk,
    rst_ni,
    st_valid,
    st_kind,
    st_dwaddr,
    sc_ok,
    lr_gnt,
    sc_gnt,
    wr_valid,
    wr_dwaddr,
    wr_gnt,
    wr_last,
    wr2_gnt,
    wr2_dwaddr,
    lr_ue,
    guard_valid,
    guard_dwaddr,
    claim_on_q,
    claim_dwaddr_q
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  localparam integer H  = CRW_NUM_HARTS;
  localparam integer A  = CRW_NUM_AGENTS;
  localparam integer DW = CRW_DWADDR_W;
  localparam integer XW = CRW_XLEN;

  input logic                                   clk;
  input logic                                   rst_ni;
  input logic [H*2-1:0]                         st_valid;
  input logic [H*CRW_KIND_W-1:0]                st_kind;
  input logic [H*DW-1:0]                        st_dwaddr;
  input logic [H-1:0]                           sc_ok;
  input logic [H-1:0]                           lr_gnt;
  input logic [H-1:0]                           sc_gnt;
  input logic [A-1:0]                           wr_valid;
  input logic [A*DW-1:0]                        wr_dwaddr;
  input logic [A-1:0]                           wr_gnt;
  input logic [A-1:0]                           wr_last;
  input logic [H-1:0]                           wr2_gnt;
  input logic [H*DW-1:0]                        wr2_dwaddr;
  input logic [H-1:0]                           lr_ue;
  input logic [H-1:0]                           guard_valid;
  input logic [H*DW-1:0]                        guard_dwaddr;
  // claim registers of the unit, reached through the bind
  input logic [H-1:0]                           claim_on_q;
  input logic [H*DW-1:0]                        claim_dwaddr_q;

  `include "crw_chk_reset.svh"

  // The reset disables the properties and also clears the shadow state, which
  // the linter reports as a mixed use of one net.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst_ni !== 1'b1 || !reset_seen);

  function automatic logic [DW-1:0] st_addr(input int h);
    return st_dwaddr[h*DW+:DW];
  endfunction

  function automatic logic [CRW_KIND_W-1:0] kind(input int h);
    return st_kind[h*CRW_KIND_W+:CRW_KIND_W];
  endfunction

  // ==========================================================================
  // Shadow reservations
  // ==========================================================================

  // Written from the rules as events in order: the writes of the cycle
  // clear (both writes of a pair of the other hart, a failed SC excepted),
  // then the LR sets and the SC clears.
  logic [H-1:0]    resv;
  logic [DW-1:0]   resv_addr [H];
  logic [H-1:0]    sc_ok_ref;

  always_comb begin
    for (int h = 0; h < H; h++) begin
      sc_ok_ref[h] = |st_valid[h*2+:2] && kind(h) == CRW_KIND_SC && resv[h]
                     && resv_addr[h] == st_addr(h);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      resv <= '0;
      for (int h = 0; h < H; h++) resv_addr[h] <= '0;
    end else begin
      for (int h = 0; h < H; h++) begin
        logic          v;
        logic [DW-1:0] ad;
        v  = resv[h];
        ad = resv_addr[h];
        // a write granted with an LR is ordered before it
        for (int a = 0; a < A; a++) begin
          logic writes;
          writes = wr_gnt[a] && !(a < H && kind(a) == CRW_KIND_SC && !sc_ok_ref[a]);
          if (a != h && writes && wr_dwaddr[a*DW+:DW] == ad) v = 1'b0;
        end
        for (int g = 0; g < H; g++) begin
          if (g != h && wr2_gnt[g] && wr2_dwaddr[g*DW+:DW] == ad) v = 1'b0;
        end
        if (lr_ue[h]) v = 1'b0;
        if (lr_gnt[h]) begin
          v  = 1'b1;
          ad = st_addr(h);
        end
        if (sc_gnt[h]) v = 1'b0;
        resv[h]      <= v;
        resv_addr[h] <= ad;
      end
    end
  end

  for (genvar h = 0; h < H; h++) begin : g_hart
    a_sc_ok : assert property (sc_ok[h] == sc_ok_ref[h]);

    // ------------------------------------------------------------ lane kinds
    a_lr_kind : assert property (lr_gnt[h] |-> st_kind[h*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_LR);
    a_sc_kind : assert property (sc_gnt[h] |-> st_kind[h*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_SC);

    // ------------------------------------------------------------ guard arms on LR only
    a_arm : assert property (
        guard_valid[h] && !$past(guard_valid[h])
        |-> $past(lr_gnt[h]) && guard_dwaddr[h*DW+:DW] == $past(st_dwaddr[h*DW+:DW]));
    a_rearm : assert property (
        guard_valid[h] && $past(guard_valid[h])
        && guard_dwaddr[h*DW+:DW] != $past(guard_dwaddr[h*DW+:DW])
        |-> $past(lr_gnt[h]));

    // ------------------------------------------------------------ guard ends
    a_end_sc : assert property (sc_gnt[h] |=> !guard_valid[h]);
    a_end_write : assert property (wr_gnt[h] && !lr_gnt[h] |=> !guard_valid[h]);
    a_end_second : assert property (wr2_gnt[h] && !lr_gnt[h] |=> !guard_valid[h]);

    // ------------------------------------------------------------ second write of a pair
    // It is a plain store granted with the head's last half, never into a
    // granule that the other hart guards. The kind is read here directly,
    // because a function body would see it after the edge.
    a_second_head : assert property (wr2_gnt[h] |-> wr_gnt[h] && wr_valid[h]
                                                    && st_kind[h*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_STORE);
    a_second_free : assert property (
        wr2_gnt[h] |-> !(guard_valid[1-h] && guard_dwaddr[(1-h)*DW+:DW] == wr2_dwaddr[h*DW+:DW]));
    a_end_ue : assert property (lr_ue[h] && !lr_gnt[h] |=> !guard_valid[h]);

    // ------------------------------------------------------------ guard length
    int unsigned age;
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) age <= 0;
      else if (!guard_valid[h] || lr_gnt[h]) age <= 0;
      else age <= age + 1;
    end
    a_length : assert property (guard_valid[h] |-> age < CRW_GUARD_CYCLES);
  end

  // ==========================================================================
  // Shadow claims
  // ==========================================================================

  // Held writes wait from the first held cycle up to the grant of their last
  // word while they stay on the granule. The arming, the turn and the claims
  // follow from them, the active guards and the shadow claims.
  logic [A-1:0]    held;
  logic [A-1:0]    waiting;
  logic [A-1:0]    waiting_q;
  logic [DW-1:0]   waiting_addr_q [A];
  logic [H-1:0]    stays;
  logic [H-1:0]    lr_blocked;
  logic [H-1:0]    claim_blocked;
  logic [H-1:0]    claim_own;
  logic [H-1:0]    eligible;
  logic [H-1:0]    armed;
  logic [H-1:0]    take;
  logic [H-1:0]    claim;
  logic [DW-1:0]   claim_addr [H];
  logic            turn;
  logic            lr_same;
  int unsigned     guard_age [H];
  int unsigned     claim_age [H];
  int unsigned     held_age [H];

  always_comb begin
    for (int a = 0; a < A; a++) begin
      held[a] = 1'b0;
      for (int g = 0; g < H; g++) begin
        if (g != a && guard_valid[g] && guard_dwaddr[g*DW+:DW] == wr_dwaddr[a*DW+:DW]) held[a] = 1'b1;
      end
      waiting[a] = wr_valid[a]
                   && (held[a] || (waiting_q[a] && waiting_addr_q[a] == wr_dwaddr[a*DW+:DW]));
    end
    for (int g = 0; g < H; g++) begin
      stays[g] = guard_valid[g]
                 && !(sc_gnt[g] || lr_gnt[g] || wr_gnt[g] || wr2_gnt[g] || lr_ue[g]
                      || guard_age[g] == CRW_GUARD_CYCLES - 1);
    end
    lr_same = lr_gnt[0] && lr_gnt[1] && st_addr(0) == st_addr(1);
    for (int h = 0; h < H; h++) begin
      lr_blocked[h] = 1'b0;
      for (int a = 0; a < A; a++) begin
        if (waiting[a] && wr_dwaddr[a*DW+:DW] == st_addr(h)) lr_blocked[h] = 1'b1;
      end
      for (int g = 0; g < H; g++) begin
        if (stays[g] && guard_dwaddr[g*DW+:DW] == st_addr(h)) lr_blocked[h] = 1'b1;
      end
      claim_blocked[h] = claim[1-h] && claim_addr[1-h] == st_addr(h);
      claim_own[h]     = claim[h] && claim_addr[h] == st_addr(h);
      eligible[h]      = lr_gnt[h] && !lr_blocked[h] && !claim_blocked[h];
    end
    for (int h = 0; h < H; h++) begin
      armed[h] = eligible[h] && !(lr_same && eligible[1-h] && turn != h[0]);
    end
    for (int h = 0; h < H; h++) begin
      take[h] = lr_gnt[h] && !armed[h] && !claim_blocked[h]
                && !(lr_same && !armed[1-h] && !claim_blocked[1-h] && turn != h[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      claim     <= '0;
      turn      <= 1'b0;
      for (int a = 0; a < A; a++) waiting_addr_q[a] <= '0;
      for (int h = 0; h < H; h++) begin
        claim_addr[h] <= '0;
        guard_age[h]  <= 0;
        claim_age[h]  <= 0;
        held_age[h]   <= 0;
      end
    end else begin
      waiting_q <= waiting & ~wr_last;
      for (int a = 0; a < A; a++) waiting_addr_q[a] <= wr_dwaddr[a*DW+:DW];
      if (lr_same && eligible == 2'b11) turn <= !turn;
      for (int h = 0; h < H; h++) begin
        guard_age[h] <= (!guard_valid[h] || lr_gnt[h]) ? 0 : guard_age[h] + 1;
        held_age[h]  <= (!claim_on_q[h] || lr_gnt[h]) ? 0 : held_age[h] + 1;
        if (take[h]) begin
          claim[h]      <= 1'b1;
          claim_addr[h] <= st_addr(h);
          claim_age[h]  <= 0;
        end else if (claim[h]) begin
          if (lr_gnt[h] || (wr_gnt[h] && kind(h) != CRW_KIND_SC) || wr2_gnt[h]
              || claim_age[h] == CRW_CLAIM_CYCLES - 1) begin
            claim[h] <= 1'b0;
          end
          claim_age[h] <= claim_age[h] + 1;
        end
      end
    end
  end

  for (genvar h = 0; h < H; h++) begin : g_claim
    a_claim_state : assert property (
        claim_on_q[h] == claim[h] && (!claim[h] || claim_dwaddr_q[h*DW+:DW] == claim_addr[h]));
    a_claim_take : assert property (
        lr_gnt[h]
        |=> claim_on_q[h] == $past(take[h])
            && (!claim_on_q[h] || claim_dwaddr_q[h*DW+:DW] == $past(st_dwaddr[h*DW+:DW])));
    a_claim_length : assert property (claim_on_q[h] |-> held_age[h] < CRW_CLAIM_CYCLES);
    a_no_arm_claimed : assert property (lr_gnt[h] && claim_blocked[h] |=> !guard_valid[h]);
    a_arm_claim : assert property (
        lr_gnt[h] && claim_own[h] && !lr_blocked[h]
        |=> guard_valid[h] && guard_dwaddr[h*DW+:DW] == $past(st_dwaddr[h*DW+:DW]));
  end

  a_one_claim : assert property (
      !(claim_on_q[0] && claim_on_q[1] && claim_dwaddr_q[0+:DW] == claim_dwaddr_q[DW+:DW]));

  c_claim_arms : cover property (lr_gnt[0] && claim_own[0] && !lr_blocked[0]);
  c_claim_blocks : cover property (lr_gnt[1] && claim_blocked[1]);

  // ==========================================================================
  // Guard exclusion
  // ==========================================================================

  for (genvar a = 0; a < A; a++) begin : g_agent
    a_grant_valid : assert property (wr_gnt[a] |-> wr_valid[a]);
  end

  a_one_guard : assert property (
      !(guard_valid[0] && guard_valid[1] && guard_dwaddr[0+:DW] == guard_dwaddr[DW+:DW]));

  a_reset : assert property (@(posedge clk) disable iff (!reset_seen) !rst_ni |-> guard_valid == '0 && sc_ok == '0);

  c_tie : cover property (lr_gnt[0] && lr_gnt[1] && st_dwaddr[0+:DW] == st_dwaddr[DW+:DW]);
  c_same_cycle_write : cover property (lr_gnt[0] && wr_gnt[2] && wr_dwaddr[2*DW+:DW] == st_dwaddr[0+:DW]);
  c_pair_breaks : cover property (wr2_gnt[1] && resv[0] && wr2_dwaddr[DW+:DW] == resv_addr[0]);
  c_pair_with_lr : cover property (lr_gnt[0] && wr2_gnt[1] && wr2_dwaddr[DW+:DW] == st_dwaddr[0+:DW]);

endmodule

bind crw_amo crw_amo_chk u_crw_amo_chk (.*);

