// ============================================================================
// crw_ord.v : Load barrier and fault cause
// ============================================================================

module crw_ord (
    clk,
    rst_ni,
    bar_set_is,
    bar_tag_is,
    bar_tail_is,
    bar_loads_is,
    ldq_valid,
    ldq_alloc_is,
    ldq_alloc_idx_is,
    stb_head_ptr,
    sq_valid,
    sq_from,
    bar_active,
    bar_block,
    flt_valid_bk,
    flt_load_bk,
    flt_align_bk,
    flt_deny_bk,
    flt_fault_bk,
    flt_cause_bk
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  // verilog_format: off
  input  wire                     clk;
  input  wire                     rst_ni;

  // ---------------------------------------------------------------- barrier set
  input  wire                     bar_set_is;
  input  wire [CRW_TAG_W-1:0]     bar_tag_is;
  input  wire [CRW_STB_PTR_W-1:0] bar_tail_is;
  input  wire                     bar_loads_is;

  // ---------------------------------------------------------------- queue state
  input  wire [CRW_LDQ_DEPTH-1:0] ldq_valid;
  input  wire                     ldq_alloc_is;
  input  wire [CRW_LDQ_IDX_W-1:0] ldq_alloc_idx_is;
  input  wire [CRW_STB_PTR_W-1:0] stb_head_ptr;
  input  wire                     sq_valid;
  input  wire [CRW_TAG_W-1:0]     sq_from;

  // ---------------------------------------------------------------- barrier state
  output wire                     bar_active;
  output wire [CRW_LDQ_DEPTH-1:0] bar_block;

  // ---------------------------------------------------------------- fault cause
  input  wire                     flt_valid_bk;
  input  wire                     flt_load_bk;
  input  wire                     flt_align_bk;
  input  wire                     flt_deny_bk;
  output wire                     flt_fault_bk;
  output wire [CRW_CAUSE_W-1:0]   flt_cause_bk;
  // verilog_format: on

  // ==========================================================================
  // Barrier
  // ==========================================================================

  reg                      active_q;
  reg  [    CRW_TAG_W-1:0] tag_q;
  reg  [CRW_STB_PTR_W-1:0] tail_q;
  reg  [CRW_LDQ_DEPTH-1:0] loads_q;
  reg  [CRW_LDQ_DEPTH-1:0] young_q;

  wire [    CRW_TAG_W-1:0] own_dist;
  wire                     own_squashed;
  wire [CRW_STB_PTR_W-1:0] tail_dist;
  wire                     stores_done;
  wire                     loads_done;
  wire                     satisfied;
  wire [CRW_LDQ_DEPTH-1:0] alloc_onehot;

  // modular tag compare, bit 5 clear means at or after sq_from
  assign own_dist = tag_q - sq_from;
  assign own_squashed = sq_valid & ~own_dist[CRW_TAG_W-1];

  // The head has passed the recorded tail once their distance is zero or
  // wraps negative. At most eight entries lie between them before that.
  assign tail_dist = tail_q - stb_head_ptr;
  assign stores_done  = (tail_dist == {CRW_STB_PTR_W{1'b0}}) |
                        (tail_dist > CRW_STB_DEPTH[CRW_STB_PTR_W-1:0]);
  assign loads_done = ~|(loads_q & ldq_valid);
  assign satisfied = stores_done & loads_done;

  assign alloc_onehot = ldq_alloc_is ? ({{(CRW_LDQ_DEPTH-1){1'b0}}, 1'b1} << ldq_alloc_idx_is)
                                     : {CRW_LDQ_DEPTH{1'b0}};

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      tag_q    <= {CRW_TAG_W{1'b0}};
      tail_q   <= {CRW_STB_PTR_W{1'b0}};
      loads_q  <= {CRW_LDQ_DEPTH{1'b0}};
      young_q  <= {CRW_LDQ_DEPTH{1'b0}};
    end else if (bar_set_is) begin
      active_q <= 1'b1;
      tag_q    <= bar_tag_is;
      tail_q   <= bar_tail_is;
      loads_q  <= bar_loads_is ? ldq_valid : {CRW_LDQ_DEPTH{1'b0}};
      young_q  <= {CRW_LDQ_DEPTH{1'b0}};
    end else if (active_q && (satisfied || own_squashed)) begin
      active_q <= 1'b0;
      loads_q  <= {CRW_LDQ_DEPTH{1'b0}};
      young_q  <= {CRW_LDQ_DEPTH{1'b0}};
    end else begin
      loads_q <= loads_q & ldq_valid;
      young_q <= (young_q & ldq_valid) | (active_q ? alloc_onehot : {CRW_LDQ_DEPTH{1'b0}});
    end
  end

  assign bar_active = active_q;
  assign bar_block = young_q;

  // ==========================================================================
  // Fault cause
  // ==========================================================================

  // Misalignment of an atomic ranks above an access fault.
  assign flt_fault_bk = flt_valid_bk & (flt_align_bk | flt_deny_bk);
  assign flt_cause_bk = !flt_fault_bk ? CRW_CAUSE_NONE   :
                        flt_align_bk  ? (flt_load_bk ? CRW_CAUSE_LD_MIS : CRW_CAUSE_ST_MIS) :
                                        (flt_load_bk ? CRW_CAUSE_LD_ACC : CRW_CAUSE_ST_ACC);

endmodule
