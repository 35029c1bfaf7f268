// ============================================================================
// crw_ref_model.svh : RVWMO reference model of the TCM
// ============================================================================

// ---------------------------------------------------------------- write record
// One record per agent write and 32-bit word. tmin and tmax bound the edge at
// which the write is granted at its bank; loads read in [issue, response - 2].
class crw_write;
  int        id;
  int        agent;
  longint    aseq;
  bit [31:0] waddr;
  bit [3:0]  mask;
  bit [31:0] data;
  longint    tmin;
  longint    tmax;
  bit        maybe;
  bit        any;

  function bit [7:0] byte_at(bit [31:0] addr);
    return data[8*addr[1:0] +: 8];
  endfunction
endclass

class crw_obs;
  crw_write rec;
  longint   seq;
  longint   own_seq;
  longint   own_last;
endclass

class crw_fence_rec;
  longint seq;
  bit     loads_before;
  crw_op  older[$];
endclass

// ---------------------------------------------------------------- model
class crw_ref_model;
  crw_pmp_model pmp[2];

  crw_write     hist[bit [31:0]][$];
  crw_write     by_agent[3][$];
  crw_write     pending[2][longint][$];
  longint       barriers[2][$];
  crw_fence_rec fences[2][$];
  crw_op        loads[2][$];
  crw_op        acquires[2][$];
  crw_obs       obs[2][bit [31:0]];
  crw_obs       unretired[2][bit [31:0]][$];
  longint       retired_seq[2] = '{-1, -1};
  crw_write     init_rec;

  bit           resv_valid[2];
  bit [31:0]    resv_granule[2];
  longint       resv_rmin[2];
  longint       resv_rmax[2];

  int           next_id;
  longint       dma_beat;
  int           hist_cap = 64;
  bit           misaligned_first = 1;

  // statistics
  int           loads_checked;
  int           forwarded;
  int           ambiguous;
  int           sc_exact;

  function new();
    pmp[0]   = new();
    pmp[1]   = new();
    init_rec = new();
    init_rec.agent = 3;
    init_rec.any   = 1;
    init_rec.tmin  = -(64'sd1 << 40);
    init_rec.tmax  = -(64'sd1 << 40);
  endfunction

  // ------------------------------------------------------------- faults
  function void expect_fault(int hart, crw_op o, output bit fault, output bit [3:0] cause);
    int        size = crw_size(o.op);
    bit        need_r;
    bit        need_w;
    bit        denied;
    bit        misaligned;
    bit [31:0] last;
    fault = 0;
    cause = CRW_CAUSE_NONE;
    if (size == 0) return;
    need_r = crw_is_load(o.op) || o.op == CRW_OP_LR || crw_is_amo(o.op);
    need_w = crw_is_store(o.op) || o.op == CRW_OP_SC || crw_is_amo(o.op);
    last   = o.addr + size - 1;
    misaligned = crw_is_atomic(o.op) && o.addr[1:0] != 0;
    denied = 0;
    for (int w = 0; w < 2; w++) begin
      bit [31:0] a = (w == 0) ? o.addr : last;
      if (a >= CRW_TCM_BASE + CRW_TCM_SIZE || a < CRW_TCM_BASE) denied = 1;
      else if (!pmp[hart].word_allowed(a, o.priv, need_r, need_w)) denied = 1;
    end
    if (misaligned && (misaligned_first || !denied)) begin
      fault = 1;
      cause = (o.op == CRW_OP_LR) ? CRW_CAUSE_LD_MIS : CRW_CAUSE_ST_MIS;
    end else if (denied) begin
      fault = 1;
      cause = need_w ? CRW_CAUSE_ST_ACC : CRW_CAUSE_LD_ACC;
    end
  endfunction

  // ------------------------------------------------------------- records
  function crw_write add_write(int agent, longint aseq, bit [31:0] waddr, bit [3:0] mask,
                               bit [31:0] data, longint tmin, longint tmax);
    crw_write w = new();
    w.id    = next_id++;
    w.agent = agent;
    w.aseq  = aseq;
    w.waddr = {waddr[31:2], 2'b00};
    w.mask  = mask;
    w.data  = data;
    w.tmin  = tmin;
    w.tmax  = tmax;
    for (int b = 0; b < 4; b++) begin
      if (mask[b]) begin
        bit [31:0] a = w.waddr + b;
        hist[a].push_back(w);
        if (hist[a].size() > hist_cap) hist[a].pop_front();
      end
    end
    if (agent < 3) begin
      int i = by_agent[agent].size();
      while (i > 0 && by_agent[agent][i-1].aseq > aseq) i--;
      by_agent[agent].insert(i, w);
      if (by_agent[agent].size() > 4096) void'(by_agent[agent].pop_front());
    end
    return w;
  endfunction

  function void remove_write(crw_write w);
    for (int b = 0; b < 4; b++) begin
      if (w.mask[b]) begin
        bit [31:0] a = w.waddr + b;
        if (hist.exists(a)) begin
          for (int k = 0; k < hist[a].size(); k++) begin
            if (hist[a][k] == w) begin
              hist[a].delete(k);
              break;
            end
          end
        end
      end
    end
    if (w.agent < 3) begin
      for (int k = 0; k < by_agent[w.agent].size(); k++) begin
        if (by_agent[w.agent][k] == w) begin
          by_agent[w.agent].delete(k);
          break;
        end
      end
    end
  endfunction

  // Splits a byte range into per-word records with data in the byte lanes
  function void add_range(int agent, longint aseq, bit [31:0] addr, int size, bit [31:0] value,
                          longint tmin, longint tmax, ref crw_write made[$]);
    bit [3:0]  mask[bit [31:0]];
    bit [31:0] data[bit [31:0]];
    for (int i = 0; i < size; i++) begin
      bit [31:0] a = addr + i;
      bit [31:0] w = {a[31:2], 2'b00};
      if (!mask.exists(w)) begin
        mask[w] = 0;
        data[w] = 0;
      end
      mask[w][a[1:0]] = 1'b1;
      data[w][8*a[1:0] +: 8] = value[8*i +: 8];
    end
    foreach (mask[w]) made.push_back(add_write(agent, aseq, w, mask[w], data[w], tmin, tmax));
  endfunction

  function longint last_barrier_below(int hart, longint seq);
    longint b = -1;
    for (int i = 0; i < barriers[hart].size(); i++) if (barriers[hart][i] < seq && barriers[hart][i] > b) b = barriers[hart][i];
    return b;
  endfunction

  // A write seen at edge m was granted before m. Older writes of the same
  // agent were granted no later, except the other half of a 64-bit word that
  // may have been merged into the same entry or beat.
  function void tighten(crw_write w, longint m);
    if (w.maybe || w.agent > 2 || m >= w.tmax) return;
    w.tmax = m;
    for (int i = by_agent[w.agent].size() - 1; i >= 0; i--) begin
      crw_write r = by_agent[w.agent][i];
      if (r.aseq >= w.aseq || r.maybe || r.tmax <= m || r.tmin >= CRW_NEVER) continue;
      if (w.agent != CRW_DMA && r.waddr[31:3] == w.waddr[31:3] && r.waddr[2] != w.waddr[2] &&
          r.aseq > last_barrier_below(w.agent, w.aseq)) continue;
      r.tmax = m;
    end
  endfunction

  function void tighten_older(int hart, longint seq, longint m);
    for (int i = 0; i < by_agent[hart].size(); i++) begin
      crw_write r = by_agent[hart][i];
      if (r.aseq < seq && !r.maybe && r.tmax > m && r.tmin < CRW_NEVER) r.tmax = m;
    end
  endfunction

  // ------------------------------------------------------------- byte check
  // who is 0 or 1 for a hart, 5 for a DMA read. Returns 1 when the byte is
  // allowed and appends the allowed values to allowed.
  function bit check_byte(int who, longint seq, bit [31:0] addr, bit [7:0] seen, logic [7:0] seen4,
                          longint rmin, longint rmax, output string allowed);
    crw_write q[$];
    crw_write own;
    crw_write cand[$];
    crw_write hit[$];
    crw_obs   prior;
    longint   own_tmin;
    longint   bound;
    longint   latest[3];
    bit       any_hit;
    bit       dup[int];

    if (hist.exists(addr)) q = hist[addr];
    q.push_back(init_rec);
    latest = '{-1, -1, -1};
    bound  = init_rec.tmin - 1;

    foreach (q[k]) begin
      crw_write w = q[k];
      if (w.agent == who && w.aseq < seq && !w.maybe && (own == null || w.aseq > own.aseq)) own = w;
      if (!w.maybe && w.tmax < rmin) begin
        if (w.tmin > bound) bound = w.tmin;
        if (w.agent < 3 && w.aseq > latest[w.agent]) latest[w.agent] = w.aseq;
      end
    end
    own_tmin = (own == null) ? 0 : own.tmin;
    if (own != null && own_tmin > bound) bound = own_tmin;
    prior = null;
    if (who < 2 && obs[who].exists(addr) && obs[who][addr].seq < seq) prior = obs[who][addr];

    foreach (q[k]) begin
      crw_write w  = q[k];
      bit       ok = 1;
      if (w.agent == who) begin
        ok = (w == own) && !(w.tmax < bound);
      end else begin
        if (w.tmin > rmax) ok = 0;
        if (w.agent < 3 && w.aseq < latest[w.agent]) ok = 0;
        if (!w.maybe && w.tmax < bound) ok = 0;
        if (own != null && (own_tmin > rmax || w == init_rec)) ok = 0;
      end
      if (ok && prior != null && w != prior.rec) begin
        if (prior.rec.agent < 3 && w.agent == prior.rec.agent && w.aseq < prior.rec.aseq) ok = 0;
        if (!w.maybe && !prior.rec.maybe && w.tmax < prior.rec.tmin) ok = 0;
        if (w.agent == who && w.aseq <= prior.own_seq) ok = 0;
        if (w == init_rec) ok = 0;
      end
      if (ok && who < 2 && !younger_allows(who, seq, addr, w)) ok = 0;
      if (ok) cand.push_back(w);
    end

    allowed = "";
    any_hit = 0;
    foreach (cand[k]) begin
      crw_write w = cand[k];
      if (w.any) begin
        any_hit = 1;
        if (allowed != "") allowed = {allowed, "|"};
        allowed = {allowed, "xx"};
        if (!$isunknown(seen4)) hit.push_back(w);
      end else begin
        bit [7:0] v = w.byte_at(addr);
        if (!dup.exists(v)) begin
          dup[v] = 1;
          if (allowed != "") allowed = {allowed, "|"};
          allowed = {allowed, $sformatf("%02h", v)};
        end
        if (seen4 === v) hit.push_back(w);
      end
    end
    if (hit.size() == 0) return 0;

    if (who < 2) begin
      crw_obs o = new();
      if (hit.size() == 1) begin
        o.rec     = hit[0];
        o.seq     = seq;
        o.own_seq = (own != null && hit[0] != own) ? own.aseq : -1;
        o.own_last = (own == null) ? -1 : own.aseq;
        if (!obs[who].exists(addr) || obs[who][addr].seq < seq) obs[who][addr] = o;
        if (seq > retired_seq[who]) unretired[who][addr].push_back(o);
        if (hit[0] == own) forwarded++;
      end else begin
        ambiguous++;
      end
    end
    if (hit.size() == 1 && hit[0].agent != who) tighten(hit[0], rmax - 1);
    return 1;
  endfunction

  // A load that answers after a younger load of its hart to the same byte
  // must not return a write that comes after the one the younger load
  // returned. An own store between the two loads lifts the rule.
  function bit younger_allows(int who, longint seq, bit [31:0] addr, crw_write w);
    if (!unretired[who].exists(addr)) return 1;
    for (int j = unretired[who][addr].size() - 1; j >= 0; j--) begin
      crw_obs n = unretired[who][addr][j];
      if (n.seq <= retired_seq[who]) begin
        unretired[who][addr].delete(j);
        continue;
      end
      if (n.seq <= seq || n.own_last > seq || w == n.rec) continue;
      if (n.rec.agent < 3 && w.agent == n.rec.agent && w.aseq > n.rec.aseq) return 0;
      if (!w.maybe && !n.rec.maybe && w.tmin > n.rec.tmax) return 0;
    end
    return 1;
  endfunction

  function bit check_bytes(int who, longint seq, bit [31:0] addr, int size, logic [31:0] seen,
                           longint rmin, longint rmax, output string expected);
    bit ok = 1;
    expected = "";
    for (int i = size - 1; i >= 0; i--) begin
      string s;
      if (!check_byte(who, seq, addr + i, seen[8*i +: 8], seen[8*i +: 8], rmin, rmax, s)) ok = 0;
      expected = {expected, "{", s, "}"};
    end
    return ok;
  endfunction

  // ------------------------------------------------------------- hart events
  function void on_issue(int hart, crw_op o, longint t);
    crw_write made[$];
    expect_fault(hart, o, o.exp_fault, o.exp_cause);
    if (crw_is_load(o.op) || o.op == CRW_OP_LR) loads[hart].push_back(o);
    if (crw_is_store(o.op) && !o.exp_fault) begin
      add_range(hart, o.seq, o.addr, crw_size(o.op), o.sdata, CRW_NEVER, CRW_NEVER, made);
      pending[hart][o.seq] = made;
    end
    if (crw_is_fence(o.op)) begin
      bit [3:0] pred = (o.op == CRW_OP_FENCE_TSO) ? 4'b0011 : o.pred;
      bit [3:0] succ = (o.op == CRW_OP_FENCE_TSO) ? 4'b0011 : o.succ;
      if (pred[CRW_FENCE_W_BIT]) begin
        tighten_older(hart, o.seq, t - 1);
        barriers[hart].push_back(o.seq);
      end
      if (succ[CRW_FENCE_R_BIT] && pred[CRW_FENCE_R_BIT]) begin
        crw_fence_rec f = new();
        f.seq = o.seq;
        for (int i = 0; i < loads[hart].size(); i++) if (loads[hart][i].seq < o.seq) f.older.push_back(loads[hart][i]);
        fences[hart].push_back(f);
      end
    end
    if (crw_is_atomic(o.op) && o.aq) acquires[hart].push_back(o);
  endfunction

  function void on_commit(int hart, crw_op o, longint t);
    if (pending[hart].exists(o.seq)) begin
      for (int i = 0; i < pending[hart][o.seq].size(); i++) pending[hart][o.seq][i].tmin = t;
      pending[hart].delete(o.seq);
    end
  endfunction

  function void on_squash(int hart, longint from_seq);
    longint drop[$];
    longint s;
    if (pending[hart].first(s)) do if (s >= from_seq) drop.push_back(s); while (pending[hart].next(s));
    foreach (drop[i]) begin
      for (int k = 0; k < pending[hart][drop[i]].size(); k++) remove_write(pending[hart][drop[i]][k]);
      pending[hart].delete(drop[i]);
    end
    for (int i = fences[hart].size() - 1; i >= 0; i--) if (fences[hart][i].seq >= from_seq) fences[hart].delete(i);
    for (int i = acquires[hart].size() - 1; i >= 0; i--) if (acquires[hart][i].seq >= from_seq) acquires[hart].delete(i);
    for (int i = loads[hart].size() - 1; i >= 0; i--) if (loads[hart][i].seq >= from_seq) loads[hart].delete(i);

    // A squashed load binds nothing, and the store it forwarded from may be
    // gone for good.
    begin
      bit [31:0] stale[$];
      bit [31:0] addr;
      foreach (obs[hart][a]) if (obs[hart][a].seq >= from_seq) stale.push_back(a);
      foreach (stale[i]) obs[hart].delete(stale[i]);
      if (unretired[hart].first(addr)) do begin
        for (int j = unretired[hart][addr].size() - 1; j >= 0; j--)
          if (unretired[hart][addr][j].seq >= from_seq) unretired[hart][addr].delete(j);
      end while (unretired[hart].next(addr));
    end
  endfunction

  // Earliest edge at which a load may read, from FENCE R,R and aq barriers
  function longint read_floor(int hart, crw_op o, output string why);
    longint floor = o.t_issue;
    why = "";
    for (int i = 0; i < fences[hart].size(); i++) begin
      crw_fence_rec f = fences[hart][i];
      if (f.seq < o.seq) begin
        foreach (f.older[k]) begin
          if (!f.older[k].answered) why = $sformatf("load answered before older tag %0d ahead of a fence", f.older[k].tag);
          else if (f.older[k].t_rsp - 1 > floor) floor = f.older[k].t_rsp - 1;
        end
      end
    end
    for (int i = 0; i < acquires[hart].size(); i++) begin
      crw_op a = acquires[hart][i];
      if (a.seq < o.seq) begin
        if (!a.answered) why = $sformatf("load answered before older %s tag %0d", a.name(), a.tag);
        else if (a.t_rsp - 1 > floor) floor = a.t_rsp - 1;
      end
    end
    return floor;
  endfunction

  function void retire_load(int hart, crw_op o);
    if (o.seq > retired_seq[hart]) retired_seq[hart] = o.seq;
    for (int i = 0; i < loads[hart].size(); i++) begin
      if (loads[hart][i] == o) begin
        loads[hart].delete(i);
        break;
      end
    end
  endfunction

  // Returns 0 with a reason when the response is wrong
  function bit on_response(int hart, crw_op o, longint t, output string expected, output string seen);
    string why;
    longint rmin;
    longint rmax = t - 2;
    int     size = crw_size(o.op);
    expected = "";
    seen = $sformatf("data 0x%08h fault %0d cause %0d", o.rsp_data, o.rsp_fault, o.rsp_cause);

    if (o.rsp_fault !== o.exp_fault || (o.exp_fault && o.rsp_cause !== o.exp_cause)) begin
      expected = o.exp_fault ? $sformatf("fault cause %0d", o.exp_cause) : "no fault";
      return 0;
    end
    if (o.exp_fault) begin
      expected = "fault data 0";
      if (o.rsp_data !== 0) return 0;
      if (pending[hart].exists(o.seq)) begin
        for (int k = 0; k < pending[hart][o.seq].size(); k++) remove_write(pending[hart][o.seq][k]);
        pending[hart].delete(o.seq);
      end
      return 1;
    end

    if (crw_is_store(o.op) || crw_is_fence(o.op)) begin
      expected = "data 0";
      return o.rsp_data === 0;
    end

    if (crw_is_load(o.op)) begin
      bit ok;
      logic [31:0] raw = o.rsp_data;
      rmin = read_floor(hart, o, why);
      if (why != "") begin
        expected = why;
        return 0;
      end
      loads_checked++;
      case (o.op)
        CRW_OP_LB:  ok = raw[31:8]  === {24{raw[7]}};
        CRW_OP_LH:  ok = raw[31:16] === {16{raw[15]}};
        CRW_OP_LBU: ok = raw[31:8]  === 0;
        CRW_OP_LHU: ok = raw[31:16] === 0;
        default:    ok = 1;
      endcase
      if (!check_bytes(hart, o.seq, o.addr, size, raw, rmin, rmax, expected)) ok = 0;
      if (!ok) expected = {"bytes ", expected, " extended"};
      return ok;
    end

    // atomics perform at the store-buffer head, so every older own store is done
    tighten_older(hart, o.seq, t - 3);
    barriers[hart].push_back(o.seq);
    rmin = o.t_commit;

    if (o.op == CRW_OP_LR) begin
      bit ok;
      loads_checked++;
      ok = check_bytes(hart, o.seq, o.addr, 4, o.rsp_data, rmin, rmax, expected);
      resv_valid[hart]   = 1;
      resv_granule[hart] = o.addr >> 3;
      resv_rmin[hart]    = rmin;
      resv_rmax[hart]    = rmax;
      return ok;
    end

    if (o.op == CRW_OP_SC) begin
      bit must_fail = 0;
      bit may_fail  = 0;
      crw_write made[$];
      if (!resv_valid[hart] || resv_granule[hart] != (o.addr >> 3)) must_fail = 1;
      else begin
        for (int b = 0; b < 8; b++) begin
          bit [31:0] a = {o.addr[31:3], 3'b000} + b;
          if (hist.exists(a)) for (int k = 0; k < hist[a].size(); k++) begin
            crw_write w = hist[a][k];
            if (w.agent != hart && w.agent < 3 && !w.maybe) begin
              if (w.tmin > resv_rmax[hart] && w.tmax < rmin) must_fail = 1;
              if (w.tmin <= rmax && w.tmax >= resv_rmin[hart]) may_fail = 1;
            end
            if (w.maybe && w.tmin <= rmax) may_fail = 1;
          end
        end
      end
      resv_valid[hart] = 0;
      if (o.rsp_data !== 0 && o.rsp_data !== 1) begin
        expected = "0 or 1";
        return 0;
      end
      if (must_fail || !may_fail) sc_exact++;
      if (must_fail && o.rsp_data === 0) begin
        expected = "1 (no valid reservation)";
        return 0;
      end
      if (!must_fail && !may_fail && o.rsp_data === 1) begin
        expected = "0 (reservation intact, no other write possible)";
        return 0;
      end
      if (o.rsp_data === 0) add_range(hart, o.seq, o.addr, 4, o.sdata, o.t_commit, t - 1, made);
      return 1;
    end

    if (crw_is_amo(o.op)) begin
      bit ok;
      crw_write made[$];
      loads_checked++;
      ok = check_bytes(hart, o.seq, o.addr, 4, o.rsp_data, rmin, rmax, expected);
      add_range(hart, o.seq, o.addr, 4, crw_amo_apply(o.op, o.rsp_data, o.sdata), o.t_commit, t - 1, made);
      return ok;
    end
    return 1;
  endfunction

  // ------------------------------------------------------------- DMA
  function void dma_write(bit [31:0] addr, bit [7:0] strb, bit [63:0] data, longint t, ref crw_write made[$]);
    bit [31:0] base = {addr[31:3], 3'b000};
    for (int h = 0; h < 2; h++) begin
      bit [3:0] m = strb[4*h +: 4];
      if (m != 0 && base + 4 * h < CRW_TCM_SIZE)
        made.push_back(add_write(CRW_DMA, dma_beat, base + 4 * h, m, data[32*h +: 32], t, CRW_NEVER));
    end
    dma_beat++;
  endfunction

  function void dma_write_done(crw_write made[$], bit [1:0] resp, longint t);
    foreach (made[i]) begin
      if (resp != CRW_AXI_OKAY) remove_write(made[i]);
      else tighten(made[i], t - 1);
    end
  endfunction

  function bit dma_read_check(bit [31:0] addr, bit [7:0] lanes, bit [63:0] data, longint rmin, longint rmax,
                              output string expected);
    bit ok = 1;
    expected = "";
    for (int i = 7; i >= 0; i--) begin
      if (lanes[i]) begin
        string s;
        bit [31:0] a = {addr[31:3], 3'b000} + i;
        if (!check_byte(5, 0, a, data[8*i +: 8], data[8*i +: 8], rmin, rmax, s)) ok = 0;
        expected = {expected, "{", s, "}"};
      end
    end
    return ok;
  endfunction

  // ------------------------------------------------------------- reset
  // Queues are emptied, so a committed store not known to be performed may
  // or may not have reached its bank.
  function void on_reset(longint t);
    for (int h = 0; h < 2; h++) begin
      longint drop[$];
      longint s;
      if (pending[h].first(s)) do drop.push_back(s); while (pending[h].next(s));
      foreach (drop[i]) begin
        for (int k = 0; k < pending[h][drop[i]].size(); k++) remove_write(pending[h][drop[i]][k]);
      end
      pending[h].delete();
      fences[h].delete();
      acquires[h].delete();
      loads[h].delete();
      resv_valid[h] = 0;
      unretired[h].delete();
      pmp[h].reset();
    end
    for (int a = 0; a < 3; a++) begin
      for (int i = 0; i < by_agent[a].size(); i++) begin
        crw_write w = by_agent[a][i];
        if (w.tmax >= CRW_NEVER / 2) begin
          w.maybe = 1;
          w.agent = 4;
        end
      end
      for (int i = by_agent[a].size() - 1; i >= 0; i--) if (by_agent[a][i].maybe) by_agent[a].delete(i);
    end
  endfunction

  // A committed SC or AMO dropped by reset may have been performed. Its value
  // is known for a swap or SC only.
  function void atomic_cut(int hart, crw_op o, longint t);
    crw_write made[$];
    if (o.op == CRW_OP_LR || o.exp_fault) return;
    add_range(hart, o.seq, o.addr, 4, o.sdata, o.t_commit, CRW_NEVER, made);
    foreach (made[i]) begin
      remove_from_agent(made[i]);
      made[i].maybe = 1;
      made[i].agent = 4;
      made[i].any   = (o.op != CRW_OP_SC && o.op != CRW_OP_AMOSWAP);
    end
  endfunction

  function void remove_from_agent(crw_write w);
    if (w.agent > 2) return;
    for (int k = 0; k < by_agent[w.agent].size(); k++) begin
      if (by_agent[w.agent][k] == w) begin
        by_agent[w.agent].delete(k);
        break;
      end
    end
  endfunction

  // Bytes ever written, for the closing read-back
  function void written_words(ref bit [31:0] words[$]);
    bit seen[bit [31:0]];
    foreach (hist[a]) begin
      bit [31:0] w = {a[31:2], 2'b00};
      if (hist[a].size() > 0 && !seen.exists(w)) begin
        seen[w] = 1;
        words.push_back(w);
      end
    end
  endfunction
endclass
