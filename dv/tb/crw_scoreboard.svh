// ============================================================================
// crw_scoreboard.svh : response monitor and per-hart protocol scoreboard
// ============================================================================

class crw_rsp_item;
  bit [5:0]    tag;
  logic [31:0] data;
  logic        fault;
  logic [3:0]  cause;
endclass

class crw_rsp_monitor;
  virtual crw_hart_if vif;
  int                 hart;

  function new(virtual crw_hart_if vif, int hart);
    this.vif  = vif;
    this.hart = hart;
  endfunction

  // Sampled values of the cycle that ended at the current edge
  function crw_rsp_item sample(bit in_reset);
    crw_rsp_item item;
    if (vif.cb.rsp_valid === 1'b1) begin
      item       = new();
      item.tag   = vif.cb.rsp_tag;
      item.data  = vif.cb.rsp_data;
      item.fault = vif.cb.rsp_fault;
      item.cause = vif.cb.rsp_cause;
    end else if (vif.cb.rsp_valid !== 1'b0 && !in_reset) begin
      crw_log::fail("rsp_valid unknown", hart, 0, "-", 0, "0 or 1", "x");
    end
    return item;
  endfunction
endclass

class crw_scoreboard;
  int     hart;
  longint issued;
  longint answered;
  longint squashed;
  longint faults;
  longint load_count;
  longint load_latency_sum;
  int     load_latency_max;
  int     latency_hist[int];

  function new(int hart);
    this.hart = hart;
  endfunction

  function void on_issue(crw_op o);
    issued++;
  endfunction

  function void on_squash(int count);
    squashed += count;
  endfunction

  // Response timing rules of the port
  function void on_response(crw_op o, longint t);
    int lat = t - o.t_issue;
    answered++;
    if (o.rsp_fault === 1'b1) faults++;
    // A load or LR that faults answers when its data would have come, which
    // is later than C2 when its bank was busy.
    // A committed AMO over an uncorrectable word answers its fault after
    // the commit, as any AMO answers.
    if (((o.rsp_fault === 1'b1 && !crw_is_load(o.op) && o.op != CRW_OP_LR && !(crw_is_amo(o.op) && o.committed && !o.exp_fault))
         || crw_is_store(o.op) || crw_is_fence(o.op)) && lat != 2)
      crw_log::fail("response not in WB cycle", hart, o.tag, o.name(), o.addr, "issue + 2",
                    $sformatf("issue + %0d", lat));
    if (lat < 2)
      crw_log::fail("response too early", hart, o.tag, o.name(), o.addr, "issue + 2 or later",
                    $sformatf("issue + %0d", lat));
    if (crw_is_atomic(o.op) && o.rsp_fault !== 1'b1 && (!o.committed || o.t_commit >= t))
      crw_log::fail("atomic answered before its commit", hart, o.tag, o.name(), o.addr,
                    "commit first", "response");
    if (crw_is_load(o.op) && o.rsp_fault !== 1'b1) begin
      load_count++;
      load_latency_sum += lat;
      if (lat > load_latency_max) load_latency_max = lat;
      latency_hist[lat]++;
    end
  endfunction

  function void clear_stats();
    load_count       = 0;
    load_latency_sum = 0;
    load_latency_max = 0;
    latency_hist.delete();
  endfunction
endclass
