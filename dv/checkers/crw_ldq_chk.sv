// ============================================================================
// crw_ldq_chk.sv : Load-queue state and order assertions
// ============================================================================

module crw_ldq_chk (
    clk,
    rst_ni,
    init_busy,
    ldq_free_avail,
    ldq_free_idx,
    alloc_valid_is,
    pass_valid_is,
    pass_idx_is,
    pass_need_is,
    pass_gnt_is,
    sel_retry,
    sel_ready,
    sel_idx,
    bk_valid,
    bk_idx,
    bk_hazard,
    wb_free_valid,
    wb_free_idx,
    keep_we,
    keep_ue_wdata,
    keep_ue,
    sq_valid,
    sq_from,
    state_q,
    tag_q,
    age_q,
    wkind_q,
    widx_q,
    valid_vec,
    retry_vec,
    ready_vec
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  localparam int N  = CRW_LDQ_DEPTH;
  localparam int IW = CRW_LDQ_IDX_W;

  // Same encodings as the queue.
  localparam logic [2:0] ST_FREE   = 3'd0;
  localparam logic [2:0] ST_WAIT   = 3'd1;
  localparam logic [2:0] ST_READY  = 3'd2;
  localparam logic [2:0] ST_RETRY  = 3'd3;
  localparam logic [2:0] ST_FLIGHT = 3'd4;
  localparam logic [1:0] WAIT_LOAD = 2'd1;

  parameter int MAX_WAIT = 4000;

  input logic                              clk;
  input logic                              rst_ni;
  input logic                              init_busy;

  // ---------------------------------------------------------------- ports
  input logic                              ldq_free_avail;
  input logic [IW-1:0]                     ldq_free_idx;
  input logic                              alloc_valid_is;
  input logic                              pass_valid_is;
  input logic [IW-1:0]                     pass_idx_is;
  input logic [1:0]                        pass_need_is;
  input logic [1:0]                        pass_gnt_is;
  input logic                              sel_retry;
  input logic                              sel_ready;
  input logic [IW-1:0]                     sel_idx;
  input logic                              bk_valid;
  input logic [IW-1:0]                     bk_idx;
  input logic                              bk_hazard;
  input logic                              wb_free_valid;
  input logic [IW-1:0]                     wb_free_idx;
  input logic [1:0]                        keep_we;
  input logic [1:0]                        keep_ue_wdata;
  input logic [1:0]                        keep_ue;
  input logic                              sq_valid;
  input logic [CRW_TAG_W-1:0]              sq_from;

  // ---------------------------------------------------------------- internal state
  input logic [2:0]                        state_q [N];
  input logic [CRW_TAG_W-1:0]              tag_q   [N];
  input logic [N-1:0]                      age_q   [N];
  input logic [1:0]                        wkind_q [N];
  input logic [IW-1:0]                     widx_q  [N];
  input logic [N-1:0]                      valid_vec;
  input logic [N-1:0]                      retry_vec;
  input logic [N-1:0]                      ready_vec;

  `include "crw_chk_reset.svh"

  // ---------------------------------------------------------------- derived
  logic age_ok;
  logic tags_unique;
  logic waits_older;

  always_comb begin
    age_ok      = 1'b1;
    tags_unique = 1'b1;
    waits_older = 1'b1;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i != j && valid_vec[i] && valid_vec[j]) begin
          if (age_q[i][j] == age_q[j][i]) age_ok = 1'b0;
          if (tag_q[i] == tag_q[j]) tags_unique = 1'b0;
        end
      end
      if (state_q[i] == ST_WAIT && wkind_q[i] == WAIT_LOAD && valid_vec[widx_q[i]] &&
          !age_q[widx_q[i]][i]) begin
        waits_older = 1'b0;
      end
    end
  end

  int unsigned busy_q [N];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < N; i++) busy_q[i] <= 0;
    end else begin
      for (int i = 0; i < N; i++) busy_q[i] <= valid_vec[i] ? busy_q[i] + (init_busy ? 0 : 1) : 0;
    end
  end

  // The reset also disables every assertion, which Verilator reports as a
  // synchronous use of an asynchronous net.
  /* verilator lint_off SYNCASYNCNET */
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_ni !== 1'b1 || !reset_seen);

  // ---------------------------------------------------------------- entry states
  a_state_legal: assert property (
      state_q[0] <= ST_FLIGHT && state_q[1] <= ST_FLIGHT && state_q[2] <= ST_FLIGHT &&
      state_q[3] <= ST_FLIGHT && state_q[4] <= ST_FLIGHT && state_q[5] <= ST_FLIGHT &&
      state_q[6] <= ST_FLIGHT && state_q[7] <= ST_FLIGHT)
    else $error("load-queue entry in an undefined state");

  a_one_retry: assert property (
      $onehot0(retry_vec))
    else $error("more than one retained load");

  a_free_avail: assert property (
      ldq_free_avail == !(&valid_vec))
    else $error("free flag disagrees with the entries");

  a_free_idx: assert property (
      ldq_free_avail |-> state_q[ldq_free_idx] == ST_FREE)
    else $error("free index names a busy entry");

  a_alloc_free: assert property (
      alloc_valid_is |-> state_q[ldq_free_idx] == ST_FREE)
    else $error("allocation into a busy entry");

  a_age: assert property (
      age_ok)
    else $error("age matrix not antisymmetric among live entries");

  a_tags: assert property (
      tags_unique)
    else $error("two live entries with one tag");

  a_wait_older: assert property (
      waits_older)
    else $error("load waits on a younger load");

  // ---------------------------------------------------------------- passes
  a_pass_entry: assert property (
      pass_valid_is && !alloc_valid_is |->
          state_q[pass_idx_is] inside {ST_READY, ST_RETRY})
    else $error("pass from an entry that is not ready or retained");

  a_pass_need: assert property (
      pass_valid_is |-> pass_need_is != 2'b00 && (pass_gnt_is & ~pass_need_is) == 2'b00)
    else $error("pass grant outside the words needed");

  a_select: assert property (
      sel_retry || sel_ready |-> state_q[sel_idx] == (sel_retry ? ST_RETRY : ST_READY))
    else $error("slot candidate in the wrong state");

  a_bk_entry: assert property (
      bk_valid |-> state_q[bk_idx] inside {ST_RETRY, ST_FLIGHT})
    else $error("bank-stage load without an entry in flight");

  a_hazard_load: assert property (
      bk_hazard |-> bk_valid)
    else $error("hazard without a load in the bank stage");

  a_free_entry: assert property (
      wb_free_valid |-> state_q[wb_free_idx] == ST_FLIGHT)
    else $error("writeback frees an entry not in flight");

  a_keep_retry: assert property (
      keep_we != 2'b00 |-> sel_retry || $past(pass_valid_is))
    else $error("half-done load kept without a retained pass");

  for (genvar w = 0; w < 2; w++) begin : g_keep
    a_keep_ue: assert property (
        keep_ue[w] == ($past(keep_we[w]) ? $past(keep_ue_wdata[w]) : $past(keep_ue[w])))
      else $error("UE flag of kept word %0d not written with its data", w);
  end

  function automatic logic at_or_after(input logic [CRW_TAG_W-1:0] tag,
                                       input logic [CRW_TAG_W-1:0] from);
    logic [CRW_TAG_W-1:0] distance;
    distance = tag - from;
    return ~distance[CRW_TAG_W-1];
  endfunction

  generate
    for (genvar i = 0; i < N; i++) begin : g_entry
      wire [CRW_TAG_W-1:0] entry_tag = tag_q[i];

      a_squash_removes: assert property (
          sq_valid |=> !(valid_vec[i] && at_or_after(tag_q[i], $past(sq_from))))
        else $error("entry %0d at or after the squashed tag survived the squash", i);

      // The condition is registered here, so that the check compares
      // registers only and samples alike in both simulators.
      logic                 spare_q;
      logic [CRW_TAG_W-1:0] spare_tag_q;

      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          spare_q     <= 1'b0;
          spare_tag_q <= '0;
        end else begin
          spare_q     <= sq_valid && valid_vec[i] && !at_or_after(tag_q[i], sq_from)
                         && !(wb_free_valid && wb_free_idx == IW'(i));
          spare_tag_q <= tag_q[i];
        end
      end

      a_squash_spares_older: assert property (
          spare_q |-> valid_vec[i] && entry_tag == spare_tag_q)
        else $error("squash removed entry %0d, which is older than the squashed tag", i);

      a_entry_bound: assert property (
          busy_q[i] < MAX_WAIT)
        else $error("entry %0d busy for %0d cycles", i, MAX_WAIT);
    end
  endgenerate

  // ---------------------------------------------------------------- cover points
  c_full: cover property (
      &valid_vec);

  c_wait_load: cover property (
      bk_hazard ##1 (state_q[0] == ST_WAIT && wkind_q[0] == WAIT_LOAD));

  c_two_ready: cover property (
      $countones(ready_vec) >= 2);

  c_keep: cover property (
      keep_we != 2'b00);

endmodule

// The wait bounds do not count the cycles of an initialization, in which
// the crossbar grants nothing.
bind crw_ldq crw_ldq_chk u_ldq_chk (
    .*,
    .init_busy(crw_top.init_busy)
);
