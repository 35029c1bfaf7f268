// ============================================================================
// crw_hart_agent.svh : hart pipeline model driving one LSU port
// ============================================================================

class crw_hart_agent;
  int                 hart;
  virtual crw_hart_if vif;
  crw_ref_model       model;
  crw_scoreboard      sb;
  crw_rsp_monitor     mon;

  crw_op              prog[$];
  crw_op              inflight[$];
  crw_op              pending;
  bit [5:0]           next_tag;
  longint             next_seq;
  bit                 in_reset;

  // ------------------------------------------------------------- knobs
  int                 gap_pct          = 10;
  int                 max_data_delay   = 4;
  int                 same_cycle_pct   = 25;
  int                 commit_delay_max = 2;
  int                 squash_permille  = 0;
  int                 fault_sq_max     = 2;
  int                 hang_limit       = 3000;
  bit                 fault_drops_younger;
  int                 squash_req_pct;
  int                 squash_self_permille;

  // ------------------------------------------------------------- cycle drives
  bit                 drv_req;
  crw_op              drv_sd;
  crw_op              drv_cmt;
  int                 drv_sq_idx;
  bit                 drv_sq_self;
  longint             last_progress;
  longint             last_csr_cycle = -1;
  bit [31:0]          csr_old;
  longint             reset_leave = -1;
  longint             first_accept_wait = -1;

  // ------------------------------------------------------------- statistics
  longint             accepted;
  longint             valid_cycles;
  longint             store_stalls;
  longint             commits;
  longint             squashes;
  longint             commit_squash_cycles;
  longint             squash_stage[int];
  longint             squash_req_cycles;
  longint             squash_accepts;
  longint             squash_self_accepts;

  function new(int hart, virtual crw_hart_if vif, crw_ref_model model);
    this.hart  = hart;
    this.vif   = vif;
    this.model = model;
    sb         = new(hart);
    mon        = new(vif, hart);
    drv_sq_idx = -1;
    in_reset   = 1;
  endfunction

  // ------------------------------------------------------------- test API
  function void push(crw_op o);
    o.done   = 0;
    o.killed = 0;
    o.issues = 0;
    prog.push_back(o);
  endfunction

  task automatic exec(crw_op o);
    push(o);
    while (!o.done) @(vif.cb);
  endtask

  task automatic wait_done(crw_op o);
    while (!o.done) @(vif.cb);
  endtask

  function bit quiet();
    return prog.size() == 0 && inflight.size() == 0 && pending == null;
  endfunction

  task automatic wait_quiet();
    while (!quiet()) @(vif.cb);
  endtask

  // ------------------------------------------------------------- reset
  function void reset_state();
    foreach (inflight[i]) begin
      inflight[i].done   = 1;
      inflight[i].killed = 1;
    end
    if (pending != null) prog.push_front(pending);
    inflight.delete();
    pending    = null;
    next_tag   = 0;
    drv_req    = 0;
    drv_sd     = null;
    drv_cmt    = null;
    drv_sq_idx = -1;
  endfunction

  // Called after the edge that ends r + 1 with r in reset_cycle. Commits up
  // to r + 1 have been taken, and what has not answered is dropped.
  function void enter_reset(longint reset_cycle);
    foreach (inflight[i]) begin
      if (inflight[i].committed && crw_is_atomic(inflight[i].op) && !inflight[i].answered)
        model.atomic_cut(hart, inflight[i], reset_cycle);
    end
    reset_state();
    in_reset = 1;
  endfunction

  // ------------------------------------------------------------- sampling
  function void sample(longint now);
    crw_rsp_item item;
    if (in_reset) begin
      last_progress = now;
      return;
    end
    if (drv_req) valid_cycles++;
    if (drv_req && pending != null && crw_is_store(pending.op) && vif.cb.req_ready !== 1'b1) store_stalls++;

    // request handshake
    if (drv_req && (drv_sq_idx >= 0 || drv_sq_self)) squash_req_cycles++;
    if (drv_req && vif.cb.req_ready === 1'b1) begin
      if (drv_sq_idx >= 0) squash_accepts++;
      if (drv_sq_self) begin
        squash_accepts++;
        squash_self_accepts++;
      end
      accept(now);
      if (drv_sq_self) drv_sq_idx = inflight.size() - 1;
    end else if (drv_sq_self && pending != null) begin
      prog.push_front(pending);
      pending = null;
    end
    else if (drv_sd != null && drv_sd == pending)
      crw_log::fail("req_ready fell within the cycle", hart, pending.tag, pending.name(), pending.addr,
                    "ready held", "ready low at the edge");

    // response, before this cycle's squash takes effect
    item = mon.sample(in_reset);
    if (item != null) on_rsp(item, now);

    // own drives of the cycle that ended
    if (drv_sd != null && drv_sd.issued) begin
      drv_sd.data_sent = 1;
      drv_sd.t_data    = now;
    end
    if (drv_cmt != null) begin
      drv_cmt.committed = 1;
      drv_cmt.t_commit  = now;
      commits++;
      model.on_commit(hart, drv_cmt, now);
      if (crw_log::trace) $display("crw_tb: trace %0d h%0d commit tag %0d", now, hart, drv_cmt.tag);
      if (drv_sq_idx >= 0) commit_squash_cycles++;
    end
    if (drv_sq_idx >= 0) apply_squash(drv_sq_idx, now);

    retire(now);
    // accepted requests wait while the TCM is initialized
    if (inflight.size() == 0 || now - last_progress < 0 || model.ecc.init_running(now)) last_progress = now;
    if (inflight.size() != 0 && now - last_progress > hang_limit) begin
      crw_log::fail("no progress", hart, inflight[0].tag, inflight[0].name(), inflight[0].addr,
                    "response or retirement", $sformatf("none for %0d cycles", hang_limit));
      last_progress = now;
    end
  endfunction

  function void accept(longint now);
    crw_op o = pending;
    if (reset_leave >= 0) begin
      first_accept_wait = now - reset_leave;
      reset_leave       = -1;
    end
    o.issued  = 1;
    o.t_issue = now;
    accepted++;
    next_tag++;
    next_seq++;
    model.on_issue(hart, o, now);
    sb.on_issue(o);
    if (crw_log::trace)
      $display("crw_tb: trace %0d h%0d issue tag %0d seq %0d %s 0x%08h sdata 0x%08h", now, hart, o.tag, o.seq,
               o.name(), o.addr, o.sdata);
    if (crw_is_fence(o.op) && (o.pred[CRW_FENCE_W_BIT] || o.op == CRW_OP_FENCE_TSO)) begin
      foreach (inflight[i]) begin
        if (crw_has_data(inflight[i].op) && !inflight[i].committed && !inflight[i].rsp_fault)
          crw_log::fail("FENCE with W predecessor accepted over a buffered store", hart, o.tag, o.name(),
                        inflight[i].addr, "store buffer empty",
                        $sformatf("tag %0d not committed", inflight[i].tag));
      end
    end
    inflight.push_back(o);
    pending = null;
  endfunction

  function void on_rsp(crw_rsp_item item, longint now);
    crw_op o;
    string expected;
    string seen;
    foreach (inflight[i]) begin
      if (inflight[i].tag == item.tag && !inflight[i].answered) begin
        o = inflight[i];
        break;
      end
    end
    if (o == null) begin
      crw_log::fail("response for a tag not in flight", hart, item.tag, "-", 0, "no response",
                    $sformatf("data 0x%08h fault %0d", item.data, item.fault));
      return;
    end
    last_progress = now;
    o.answered  = 1;
    o.t_rsp     = now;
    o.rsp_data  = item.data;
    o.rsp_fault = item.fault;
    o.rsp_cause = item.cause;
    sb.on_response(o, now);
    crw_log::checks++;
    if ($isunknown({item.data, item.fault, item.cause}))
      crw_log::fail("unknown bits in a response", hart, o.tag, o.name(), o.addr, "known bits",
                    $sformatf("data 0x%08h fault %b cause %b", item.data, item.fault, item.cause));
    if (crw_log::trace)
      $display("crw_tb: trace %0d h%0d rsp tag %0d %s 0x%08h data 0x%08h fault %0d", now, hart, o.tag, o.name(),
               o.addr, item.data, item.fault);
    if (!model.on_response(hart, o, now, expected, seen))
      crw_log::fail("wrong response", hart, o.tag, o.name(), o.addr, expected, seen);
    if (o.rsp_fault === 1'b1) begin
      o.rsp_fault = 1;
      o.sq_due    = now + 1 + $urandom_range(0, fault_sq_max);
    end else begin
      o.rsp_fault = 0;
      if (o.commit_delay >= 0) o.commit_at = now + o.commit_delay;
      else o.commit_at = now + $urandom_range(0, commit_delay_max);
    end
  endfunction

  function void apply_squash(int idx, longint now);
    crw_op from = inflight[idx];
    int    count = inflight.size() - idx;
    squashes++;
    sb.on_squash(count);
    if (crw_log::trace) $display("crw_tb: trace %0d h%0d squash from tag %0d", now, hart, from.tag);
    squash_stage[now - from.t_issue]++;
    model.on_squash(hart, from.seq);
    // A request presented in the squash cycle and refused is squashed too,
    // so it is numbered again after the squash.
    if (pending != null) begin
      prog.push_front(pending);
      pending = null;
    end
    for (int i = inflight.size() - 1; i >= idx; i--) begin
      crw_op o = inflight[i];
      if (i == idx && o.answered && o.rsp_fault) begin
        o.done    = 1;
        o.fault   = 1;
        o.cause   = o.rsp_cause;
      end else if (fault_drops_younger && from.answered && from.rsp_fault) begin
        o.done   = 1;
        o.killed = 1;
      end else begin
        if (o.fresh_data) o.sdata = crw_has_data(o.op) ? model.fresh_value(o.addr, crw_size(o.op)) : $urandom();
        prog.push_front(o);
      end
    end
    while (inflight.size() > idx) void'(inflight.pop_back());
    next_tag = from.tag;

    // the trap handler takes over after a fault, so the rest of the program is dropped
    if (fault_drops_younger && from.answered && from.rsp_fault) begin
      foreach (prog[i]) begin
        prog[i].done   = 1;
        prog[i].killed = 1;
      end
      prog.delete();
    end
  endfunction

  function bit retirable(crw_op o);
    if (!o.answered || o.rsp_fault) return 0;
    if (o.need_commit() && !o.committed) return 0;
    return 1;
  endfunction

  function void retire(longint now);
    while (inflight.size() > 0 && retirable(inflight[0])) begin
      crw_op o = inflight.pop_front();
      o.fault = 0;
      o.rdata = o.rsp_data;
      o.done  = 1;
      if (crw_is_load(o.op) || o.op == CRW_OP_LR) model.retire_load(hart, o);
      last_progress = now;
    end
  endfunction

  // ------------------------------------------------------------- driving
  function bit commit_ready(crw_op o, longint now);
    if (o.committed || !o.need_commit()) return 0;
    if (crw_has_data(o.op) && !o.data_sent) return 0;
    if (crw_is_store(o.op)) return o.answered && !o.rsp_fault && now >= o.commit_at;
    if (o.answered && o.rsp_fault) return 0;
    // atomics once the fault slot has passed, or earlier when asked
    if (o.commit_early > 0) return now + 1 >= o.t_issue + o.commit_early;
    return now >= o.t_issue + 2;
  endfunction

  function int squash_index(longint now);
    int first = 0;
    // the port ignores the commit of an op whose response is a fault
    foreach (inflight[i]) begin
      if ((inflight[i].committed && !(inflight[i].answered && inflight[i].rsp_fault)) || inflight[i] == drv_cmt)
        first = i + 1;
    end
    foreach (inflight[i]) begin
      if (i >= first && inflight[i].answered && inflight[i].rsp_fault && now + 1 >= inflight[i].sq_due) return i;
    end
    foreach (inflight[i]) begin
      if (i >= first && inflight[i].squash_at > 0 && now + 1 == inflight[i].t_issue + inflight[i].squash_at) begin
        inflight[i].squash_at = 0;
        return i;
      end
    end
    if (squash_permille > 0 && first < inflight.size() && $urandom_range(0, 999) < squash_permille)
      return $urandom_range(first, inflight.size() - 1);
    return -1;
  endfunction

  function void drive(longint now);
    bit [5:0] oldest;
    bit       sq_keep;
    drv_sd     = null;
    drv_cmt    = null;
    drv_sq_idx = -1;
    drv_sq_self = 0;
    drv_req    = 0;
    vif.sd_valid  = 1'b0;
    vif.cmt_valid = 1'b0;
    vif.sq_valid  = 1'b0;
    if (in_reset && vif.rst_ni === 1'b1) begin
      in_reset    = 0;
      reset_leave = now;
      if (crw_log::trace) $display("crw_tb: trace %0d h%0d out of reset, driving from here", now, hart);
    end
    if (in_reset) begin
      vif.req_valid = 1'b0;
      return;
    end

    // commit the oldest op
    if (inflight.size() > 0 && commit_ready(inflight[0], now)) begin
      drv_cmt       = inflight[0];
      vif.cmt_valid = 1'b1;
      vif.cmt_tag   = drv_cmt.tag;
    end

    // squash, which withdraws the request of this cycle unless the knob
    // keeps one presented
    drv_sq_idx = squash_index(now);
    sq_keep    = 0;
    if (drv_sq_idx >= 0) begin
      vif.sq_valid = 1'b1;
      vif.sq_from  = inflight[drv_sq_idx].tag;
      sq_keep      = $urandom_range(0, 99) < squash_req_pct;
      if (pending != null && !sq_keep) begin
        prog.push_front(pending);
        pending = null;
      end
    end

    // late store data, oldest first
    foreach (inflight[i]) begin
      crw_op o = inflight[i];
      if (drv_sq_idx >= 0 && i >= drv_sq_idx) break;
      if (crw_has_data(o.op) && !o.data_sent && now + 1 >= o.t_issue + o.data_delay) begin
        drv_sd       = o;
        vif.sd_valid = 1'b1;
        vif.sd_tag   = o.tag;
        vif.sd_data  = o.sdata;
        break;
      end
    end

    // new request, where a NOP in the program is one idle cycle, and no
    // idle gap before the first request after a reset, whose acceptance in
    // the third cycle the reset tests check
    if (drv_sq_idx < 0 && pending == null && prog.size() > 0 && prog[0].op == CRW_OP_NOP) begin
      crw_op n = prog.pop_front();
      n.done = 1;
    end else if ((drv_sq_idx < 0 || sq_keep) && pending == null && prog.size() > 0 && prog[0].op != CRW_OP_NOP
                 && (reset_leave >= 0 || $urandom_range(0, 99) >= gap_pct)) begin
      oldest = (inflight.size() > 0) ? inflight[0].tag : next_tag;
      if (6'(next_tag - oldest) < CRW_TAG_WINDOW) begin
        pending = prog.pop_front();
        pending.start_issue();
        pending.hart = hart;
        pending.tag  = next_tag;
        pending.seq  = next_seq;
        if (pending.data_delay >= 0) ;
        else if ($urandom_range(0, 99) < same_cycle_pct) pending.data_delay = 0;
        else pending.data_delay = $urandom_range(1, max_data_delay);
      end
    end
    // a squash from the tag of the request presented in the same cycle
    if (pending != null && drv_sq_idx < 0
        && (pending.squash_self || $urandom_range(0, 999) < squash_self_permille)) begin
      pending.squash_self = 0;
      drv_sq_self  = 1;
      vif.sq_valid = 1'b1;
      vif.sq_from  = pending.tag;
    end
    if (pending != null) begin
      drv_req       = 1;
      vif.req_valid = 1'b1;
      vif.req_op    = pending.op;
      vif.req_tag   = pending.tag;
      vif.req_addr  = pending.addr;
      vif.req_priv  = pending.priv;
      vif.req_aq    = pending.aq;
      vif.req_rl    = pending.rl;
      vif.req_pred  = pending.pred;
      vif.req_succ  = pending.succ;
    end else begin
      vif.req_valid = 1'b0;
    end
  endfunction

  // Store data in the request cycle, once ready is known for this cycle
  function void drive_late();
    if (in_reset || !drv_req || drv_sd != null || pending == null) return;
    if (!crw_has_data(pending.op) || pending.data_delay != 0) return;
    if (vif.req_ready !== 1'b1) return;
    drv_sd       = pending;
    vif.sd_valid = 1'b1;
    vif.sd_tag   = pending.tag;
    vif.sd_data  = pending.sdata;
  endfunction

  // ------------------------------------------------------------- CSR port
  function bit is_ecc_csr(bit [11:0] addr);
    return addr[11:4] == CRW_CSR_ECC_BLOCK;
  endfunction

  function bit ecc_csr_exists(bit [11:0] addr);
    return addr >= CRW_CSR_ECCCTL && addr <= CRW_CSR_ECCINJ;
  endfunction

  // Raw access. A PMP write checks the old value it returns and updates the
  // PMP model. A request taken in r + 1 is dropped by reset without a
  // response, so it is presented again once the ports open.
  task automatic csr_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit error);
    int        waited = 0;
    int        accepted_at;
    longint    t_req;
    bit        low_before;
    bit        dropped;
    bit [31:0] old_value;
    do begin
      @(vif.cb);
      low_before = vif.cb.rst_ni !== 1'b1;
      #1;
      vif.csr_req_valid = 1'b1;
      vif.csr_req_write = write;
      vif.csr_req_addr  = addr;
      vif.csr_req_wdata = wdata;
      do begin
        @(vif.cb);
        waited++;
        dropped    = low_before && vif.cb.rst_ni !== 1'b1;
        low_before = vif.cb.rst_ni !== 1'b1;
      end while (vif.cb.csr_req_ready !== 1'b1 && waited < 100);
      old_value = model.pmp[hart].csr_read(addr);
      csr_old   = old_value;
      #1;
      vif.csr_req_valid = 1'b0;
      if (dropped && waited < 100) begin
        if (crw_log::trace) $display("crw_tb: trace %0d h%0d csr request taken in r + 1", crw_log::now, hart);
        while (vif.rst_ni !== 1'b1) @(vif.cb);
      end
    end while (dropped && waited < 100);
    t_req       = crw_log::now;
    accepted_at = waited;
    do begin
      @(vif.cb);
      waited++;
    end while (vif.cb.csr_rsp_valid !== 1'b1 && waited < 100);
    crw_log::checks++;
    if (waited < 100 && waited != accepted_at + 1)
      crw_log::fail("CSR response timing", hart, 0, write ? "csrw" : "csrr", {20'd0, addr}, "one cycle after the request",
                    $sformatf("%0d cycles", waited - accepted_at));
    if (waited >= 100) begin
      crw_log::fail("CSR access timed out", hart, 0, write ? "csrw" : "csrr", {20'd0, addr}, "response", "none");
      error = 1;
      rdata = 0;
      return;
    end
    rdata = vif.cb.csr_rsp_rdata;
    error = vif.cb.csr_rsp_error;
    last_csr_cycle = t_req;
    // ECC registers are checked by the port monitor of the environment
    if (is_ecc_csr(addr)) return;
    if (write && !error) begin
      crw_log::checks++;
      if (rdata !== old_value)
        crw_log::fail("CSR write returns the old value", hart, 0, "csrw", {20'd0, addr},
                      $sformatf("0x%08h", old_value), $sformatf("0x%08h", rdata));
      // A write answered in r or r + 1 is undone by the reset of the PMP
      // registers, which the model may already have applied.
      if (vif.cb.rst_ni === 1'b1) model.pmp[hart].csr_write(addr, wdata);
    end
  endtask

  task automatic csr_write(bit [11:0] addr, bit [31:0] wdata);
    bit [31:0] rdata;
    bit        error;
    csr_access(1, addr, wdata, rdata, error);
    if (error) crw_log::fail("CSR write refused", hart, 0, "csrw", {20'd0, addr}, "no error", "error");
  endtask

  task automatic csr_check(bit [11:0] addr);
    bit [31:0] rdata;
    bit [31:0] expected;
    bit        error;
    csr_access(0, addr, 0, rdata, error);
    if (is_ecc_csr(addr)) return;
    expected = csr_old;
    if (error || rdata !== expected)
      crw_log::fail("CSR read", hart, 0, "csrr", {20'd0, addr}, $sformatf("0x%08h", expected),
                    $sformatf("0x%08h error %0d", rdata, error));
  endtask
endclass
