// ============================================================================
// crw_ord_chk.sv : Barrier and fault-cause assertions
// ============================================================================

module crw_ord_chk (
    clk,
    rst_ni,
    init_busy,
    bar_set_is,
    bar_loads_is,
    ldq_valid,
    ldq_alloc_is,
    ldq_alloc_idx_is,
    sq_valid,
    sq_from,
    bar_active,
    bar_block,
    flt_valid_bk,
    flt_load_bk,
    flt_align_bk,
    flt_deny_bk,
    flt_fault_bk,
    flt_cause_bk,
    tag_q,
    loads_q,
    young_q
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  localparam int N  = CRW_LDQ_DEPTH;

  parameter int MAX_WAIT = 4000;

  input logic                              clk;
  input logic                              rst_ni;
  input logic                              init_busy;

  // ---------------------------------------------------------------- ports
  input logic                              bar_set_is;
  input logic                              bar_loads_is;
  input logic [N-1:0]                      ldq_valid;
  input logic                              ldq_alloc_is;
  input logic [CRW_LDQ_IDX_W-1:0]          ldq_alloc_idx_is;
  input logic                              sq_valid;
  input logic [CRW_TAG_W-1:0]              sq_from;
  input logic                              bar_active;
  input logic [N-1:0]                      bar_block;
  input logic                              flt_valid_bk;
  input logic                              flt_load_bk;
  input logic                              flt_align_bk;
  input logic                              flt_deny_bk;
  input logic                              flt_fault_bk;
  input logic [CRW_CAUSE_W-1:0]            flt_cause_bk;

  // ---------------------------------------------------------------- internal state
  input logic [CRW_TAG_W-1:0]              tag_q;
  input logic [N-1:0]                      loads_q;
  input logic [N-1:0]                      young_q;

  `include "crw_chk_reset.svh"

  int unsigned active_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) active_q <= 0;
    else active_q <= bar_active ? active_q + (init_busy ? 0 : 1) : 0;
  end

  // The reset also disables every assertion, which Verilator reports as a
  // synchronous use of an asynchronous net.
  /* verilator lint_off SYNCASYNCNET */
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_ni !== 1'b1 || !reset_seen);

  // ---------------------------------------------------------------- barrier
  a_set_idle: assert property (
      bar_set_is |-> !bar_active)
    else $error("barrier set while one is active");

  a_set_records: assert property (
      bar_set_is |=> bar_active && loads_q == ($past(bar_loads_is) ? $past(ldq_valid) : '0) &&
                     young_q == '0)
    else $error("barrier did not record the older loads");

  a_block_active: assert property (
      bar_block != '0 |-> bar_active)
    else $error("loads blocked with no barrier");

  a_sets_disjoint: assert property (
      (loads_q & young_q) == '0)
    else $error("a load is both older and younger than the barrier");

  a_young_new: assert property (
      bar_active && ldq_alloc_is && !bar_set_is |=> young_q[$past(ldq_alloc_idx_is)] || !bar_active)
    else $error("load taken under the barrier is not held by it");

  // A squash from the barrier op or an older tag ends the barrier. The op may
  // be an LR or AMO that has already answered with a fault.
  logic [CRW_TAG_W-1:0] own_distance;
  assign own_distance = tag_q - sq_from;

  a_squash_ends: assert property (
      bar_active && sq_valid && !own_distance[CRW_TAG_W-1] |=> !bar_active)
    else $error("barrier still active after a squash of its op");

  a_bar_bound: assert property (
      active_q < MAX_WAIT)
    else $error("barrier active for %0d cycles", MAX_WAIT);

  // ---------------------------------------------------------------- fault cause
  a_cause: assert property (
      flt_valid_bk |-> flt_cause_bk == (flt_align_bk ? (flt_load_bk ? CRW_CAUSE_LD_MIS : CRW_CAUSE_ST_MIS) :
                                        flt_deny_bk  ? (flt_load_bk ? CRW_CAUSE_LD_ACC : CRW_CAUSE_ST_ACC) :
                                                       CRW_CAUSE_NONE))
    else $error("fault cause %0d does not follow the priority", flt_cause_bk);

  a_fault_flag: assert property (
      flt_fault_bk == (flt_valid_bk && (flt_align_bk || flt_deny_bk)))
    else $error("fault flag disagrees with its sources");

  // ---------------------------------------------------------------- cover points
  c_fence_loads: cover property (
      bar_set_is && bar_loads_is && ldq_valid != '0);

  c_block: cover property (
      bar_block != '0);

  c_release: cover property (
      bar_active ##1 !bar_active);

endmodule

// The barrier bound does not count the cycles of an initialization, in which
// the crossbar grants nothing.
bind crw_ord crw_ord_chk u_ord_chk (
    .*,
    .init_busy(crw_top.init_busy)
);
