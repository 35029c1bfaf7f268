// ============================================================================
// crw_agu_chk.sv : Issue slot, lane and response assertions
// ============================================================================

module crw_agu_chk (
    clk,
    rst_ni,
    init_busy,
    req_valid,
    req_ready,
    req_op,
    req_tag,
    req_addr,
    sq_valid,
    sq_from,
    accept,
    sel_atom,
    pass_old,
    pass_new,
    op_load,
    op_store,
    op_atom,
    op_fence,
    fence_after_w,
    is_squashed,
    pass_cut,
    ldq_sel_retry,
    ldq_free_avail,
    alloc_valid_is,
    alloc_two_is,
    stb_room,
    stb_empty,
    ld_valid_is,
    ld_waddr_is,
    ld_gnt_is,
    atom_req,
    atom_kind,
    atom_slot_is,
    st_gnt_is,
    bar_active,
    bar_set_is,
    kill_valid_bk,
    wb_valid,
    wb_tag,
    wb_class,
    wb_fault,
    wb_cause,
    wb_amo
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  parameter int MAX_WAIT = 4000;

  input logic                              clk;
  input logic                              rst_ni;
  input logic                              init_busy;

  // ---------------------------------------------------------------- ports
  input logic                              req_valid;
  input logic                              req_ready;
  input logic [CRW_OP_W-1:0]               req_op;
  input logic [CRW_TAG_W-1:0]              req_tag;
  input logic [CRW_XLEN-1:0]               req_addr;
  input logic                              sq_valid;
  input logic [CRW_TAG_W-1:0]              sq_from;
  input logic                              ldq_sel_retry;
  input logic                              ldq_free_avail;
  input logic                              alloc_valid_is;
  input logic                              alloc_two_is;
  input logic [1:0]                        stb_room;
  input logic                              stb_empty;
  input logic [1:0]                        ld_valid_is;
  input logic [2*CRW_WADDR_W-1:0]          ld_waddr_is;
  input logic [1:0]                        ld_gnt_is;
  input logic                              atom_req;
  input logic [CRW_KIND_W-1:0]             atom_kind;
  input logic                              atom_slot_is;
  input logic [1:0]                        st_gnt_is;
  input logic                              bar_active;
  input logic                              bar_set_is;
  input logic                              kill_valid_bk;
  input logic                              wb_valid;
  input logic [CRW_TAG_W-1:0]              wb_tag;
  input logic [1:0]                        wb_class;
  input logic                              wb_fault;
  input logic [CRW_CAUSE_W-1:0]            wb_cause;
  input logic                              wb_amo;

  // ---------------------------------------------------------------- internal state
  input logic                              accept;
  input logic                              sel_atom;
  input logic                              pass_old;
  input logic                              pass_new;
  input logic                              op_load;
  input logic                              op_store;
  input logic                              op_atom;
  input logic                              op_fence;
  input logic                              fence_after_w;
  input logic                              is_squashed;
  input logic                              pass_cut;

  `include "crw_chk_reset.svh"

  // ---------------------------------------------------------------- derived
  function automatic logic at_or_after(input logic [CRW_TAG_W-1:0] tag,
                                       input logic [CRW_TAG_W-1:0] from);

    logic [CRW_TAG_W-1:0] distance;
    distance = tag - from;
    return ~distance[CRW_TAG_W-1];
  endfunction

  logic op_legal;
  assign op_legal = op_load | op_store | op_atom | op_fence;

  // Tags accepted and not yet answered or squashed, with their age.
  logic [63:0] open_q;
  int unsigned age_q [64];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      for (int t = 0; t < 64; t++) age_q[t] <= 0;
    end else begin
      for (int t = 0; t < 64; t++) begin
        logic open_next;
        open_next = open_q[t];
        if (wb_valid && wb_tag == CRW_TAG_W'(t)) open_next = 1'b0;
        if (sq_valid && at_or_after(CRW_TAG_W'(t), sq_from)) open_next = 1'b0;
        if (accept && req_tag == CRW_TAG_W'(t) &&
            !(sq_valid && at_or_after(req_tag, sq_from))) open_next = 1'b1;
        open_q[t] <= open_next;
        age_q[t]  <= open_next ? age_q[t] + (init_busy ? 0 : 1) : 0;
      end
    end
  end

  // The reset also disables every assertion, which Verilator reports as a
  // synchronous use of an asynchronous net.
  /* verilator lint_off SYNCASYNCNET */
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_ni !== 1'b1 || !reset_seen);

  // ---------------------------------------------------------------- request port
  a_req_hold: assert property (
      req_valid && !req_ready && !sq_valid ##1 req_valid
      |-> $stable(req_op) && $stable(req_tag) && $stable(req_addr))
    else $error("hart changed a request before it was taken");

  // The top level closes the port at once when its reset asserts, and the
  // synchronized reset of this unit follows two cycles later. Only a squash
  // or that reset may take away a request that was not accepted.
  a_req_stays: assert property (
      @(posedge clk) disable iff (!reset_seen)
      reset_seen && rst_ni === 1'b1 && req_valid && !req_ready && !sq_valid
      ##1 !req_valid && !sq_valid
      |-> ##2 rst_ni !== 1'b1)
    else $error("request withdrawn without a squash or a reset");

  a_req_closed: assert property (
      @(posedge clk) disable iff (!reset_seen)
      reset_seen && rst_ni === 1'b0 |-> !accept && !sq_valid)
    else $error("request or squash taken in reset");

  a_req_op: assert property (
      req_valid |-> op_legal)
    else $error("request op is not defined");

  a_tag_free: assert property (
      accept |-> !open_q[req_tag])
    else $error("hart reused tag %0d while it was in flight", req_tag);

  a_fence_w: assert property (
      accept && fence_after_w |-> stb_empty)
    else $error("FENCE with predecessor W taken with stores buffered");

  a_barrier_once: assert property (
      bar_set_is |-> !bar_active)
    else $error("second barrier op taken while the first is active");

  // ---------------------------------------------------------------- issue slot
  a_slot_one: assert property (
      $onehot0({sel_atom, pass_old, accept}))
    else $error("issue slot given to more than one user");

  a_retry_keeps_slot: assert property (
      ldq_sel_retry |-> pass_old && !atom_slot_is && !req_ready && ld_valid_is != 2'b00)
    else $error("retained load lost the issue slot");

  // An atomic keeps the slot until its grant, or until a guard holds it.
  a_atom_slot_stays: assert property (
      atom_slot_is && st_gnt_is == 2'b00 |=> atom_slot_is || !atom_req)
    else $error("atomic lost the issue slot before its grant");

  a_atom_slot: assert property (
      atom_slot_is |-> atom_req)
    else $error("atomic slot without a request");

  a_load_room: assert property (
      pass_new |-> ldq_free_avail)
    else $error("load taken with the load queue full");

  a_store_room: assert property (
      alloc_valid_is |-> (alloc_two_is ? stb_room[1] : stb_room[0]))
    else $error("store taken without store-buffer room");

  // ---------------------------------------------------------------- load lane
  a_lane_pair: assert property (
      ld_valid_is[1] |-> ld_waddr_is[2*CRW_WADDR_W-1:CRW_WADDR_W] ==
                         ld_waddr_is[CRW_WADDR_W-1:0] + 1'b1)
    else $error("upper load word is not the next word");

  // A load word not granted is offered again in the next cycle, unless the
  // load was squashed or its pass was cut by the earlier pass.
  for (genvar w = 0; w < 2; w++) begin : g_lane_word
    a_lane_stays: assert property (
        ld_valid_is[w] && !ld_gnt_is[w] && !is_squashed && !pass_cut
        |=> ld_valid_is[w] && $stable(ld_waddr_is[w*CRW_WADDR_W+:CRW_WADDR_W]))
      else $error("load word %0d left the lane before its grant", w);
  end

  a_lane_owner: assert property (
      ld_valid_is != 2'b00 |-> pass_old || pass_new)
    else $error("load lane driven without a load in the slot");

  // ---------------------------------------------------------------- responses
  a_rsp_open: assert property (
      wb_valid |-> open_q[wb_tag])
    else $error("response for tag %0d that is not in flight", wb_tag);

  a_rsp_fault_class: assert property (
      wb_valid && wb_fault |-> wb_class == 2'd1 &&
          wb_cause inside {CRW_CAUSE_LD_MIS, CRW_CAUSE_LD_ACC, CRW_CAUSE_ST_MIS, CRW_CAUSE_ST_ACC})
    else $error("fault response with class %0d cause %0d", wb_class, wb_cause);

  // The writeback stage tells an AMO from an LR, because their UE faults
  // differ in cause.
  a_atom_rsp: assert property (
      atom_slot_is && st_gnt_is != 2'b00
      |-> ##2 wb_valid && wb_amo == ($past(atom_kind, 2) == CRW_KIND_AMO)
              && wb_class == (($past(atom_kind, 2) == CRW_KIND_SC) ? 2'd3 : 2'd2))
    else $error("granted atomic answers two cycles later with a wrong class or AMO flag");

  a_amo_class: assert property (
      wb_valid && wb_amo |-> wb_class == 2'd2)
    else $error("AMO flag on a response that is not an atomic");

  a_kill_fault: assert property (
      kill_valid_bk && !sq_valid |=> wb_valid && wb_fault)
    else $error("store-buffer kill without a fault response");

  generate
    for (genvar t = 0; t < 64; t++) begin : g_tag
      a_rsp_bound: assert property (
          age_q[t] < MAX_WAIT)
        else $error("tag %0d unanswered for %0d cycles", t, MAX_WAIT);
    end
  endgenerate

  // ---------------------------------------------------------------- cover points
  c_split_load: cover property (
      pass_new && ld_valid_is == 2'b11 && ld_gnt_is == 2'b11);

  c_half_granted: cover property (
      ld_valid_is == 2'b11 && ld_gnt_is != 2'b11 && ld_gnt_is != 2'b00 ##1 ldq_sel_retry);

  c_retry: cover property (
      ldq_sel_retry [* 3]);

  c_atom_slot: cover property (
      atom_slot_is);

  c_fault: cover property (
      wb_valid && wb_fault);

  c_squash_response: cover property (
      wb_valid && sq_valid && at_or_after(wb_tag, sq_from));

endmodule

// The wait bounds do not count the cycles of an initialization, in which
// the crossbar grants nothing.
bind crw_agu crw_agu_chk u_agu_chk (
    .*,
    .init_busy(crw_top.init_busy)
);
