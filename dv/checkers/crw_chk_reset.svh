// ============================================================================
// crw_chk_reset.svh : first-reset flag of the bound checkers
// ============================================================================

// Assertions wait for the first reset, because a random start state
// is legal until the synchronized reset has reached the units.
logic reset_seen = 1'b0;

// The first reset counts one edge late, because disable iff reads the
// reset after the edge while the properties sample the state before it.
// The reset is read only at clock edges. In the unit checkers rst_ni is the
// synchronized reset. In the top checker it is the port, sampled low first at
// the end of cycle r, so the flag is set at the edge at which the
// synchronized reset falls and the first cycle checked is r + 2.
logic reset_hit = 1'b0;

always @(posedge clk) begin
  if (rst_ni !== 1'b1) reset_hit <= 1'b1;
  reset_seen <= reset_hit;
end
