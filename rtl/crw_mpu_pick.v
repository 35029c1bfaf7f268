// ============================================================================
// crw_mpu_pick.v : Lowest-index priority tree with one-bit payload
// ============================================================================

module crw_mpu_pick (
    hit,
    value,
    any_hit,
    picked
);

  parameter integer WIDTH = 16;

  // verilog_format: off
  input  wire [WIDTH-1:0] hit;
  input  wire [WIDTH-1:0] value;
  output wire             any_hit;
  output wire             picked;
  // verilog_format: on

  // ---------------------------------------------------------------- tree
  // Pairs are merged in place, level by level, so the depth is log2(WIDTH)
  // muxes. Node n of a level reads nodes 2n and 2n+1 of the level below,
  // which have not been overwritten yet. WIDTH must be a power of two.
  reg [WIDTH-1:0] level_hit;
  reg [WIDTH-1:0] level_value;

  always @(*) begin : p_tree
    integer count;
    integer node;
    level_hit   = hit;
    level_value = value;
    for (count = WIDTH / 2; count >= 1; count = count / 2) begin
      for (node = 0; node < count; node = node + 1) begin
        level_value[node] = level_hit[2*node] ? level_value[2*node] : level_value[2*node+1];
        level_hit[node]   = level_hit[2*node] || level_hit[2*node+1];
      end
    end
  end

  assign any_hit = level_hit[0];
  assign picked  = level_value[0];

endmodule
