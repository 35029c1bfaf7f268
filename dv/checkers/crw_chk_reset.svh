// ============================================================================
// crw_chk_reset.svh : first-reset flag of the bound checkers
// ============================================================================

// Assertions wait for the first reset, because a random start state
// is legal until the synchronized reset has reached the units.
logic reset_seen = 1'b0;

// The first reset counts one edge late, because disable iff reads the
// reset after the edge while the properties sample the state before it.
logic reset_hit = 1'b0;

always @(posedge clk) begin
  if (rst_ni !== 1'b1) reset_hit <= 1'b1;
  reset_seen <= reset_hit;
end
