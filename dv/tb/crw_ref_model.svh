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
  bit        gone;

  // ECC: kind of write, syndromes an injection may leave, joined the state
  int        ecc_what = -1;
  crw_synset inj = crw_synset'(1);
  bit        ecc_noted;

  // values an AMO cut by reset may have written, one per old word it may
  // have read
  bit [31:0] alts[$];
  crw_op     cut_op;
  int        cut_hart;
  longint    cut_read;

  // coherence order of the word, as far as observed
  crw_write  read_src[4];
  crw_write  later[int];
  int        later_why[int];
  int        visit;
  crw_write  via;
  int        via_why;

  // an AMO that read every byte of this write, and the write an AMO read
  crw_write  amo_next;
  crw_write  amo_src;

  // store merges: the earlier write this one may join, the merges that all
  // must have happened for it, the later stores that may join it, and the
  // earliest cycle in which its write may be granted
  crw_write  join_to;
  crw_merge  join_via[$];
  crw_write  joiners[$];
  longint    early;

  // fill reads made ahead of the commit: first cycle one may be granted,
  // and the last one for a store squashed or cut by reset
  longint    fill_lo = CRW_NEVER;
  longint    fill_hi = CRW_NEVER;
  bit        fill_noted;

  function longint fill_from();
    return (fill_lo < tmin) ? fill_lo : tmin;
  endfunction

  function bit [7:0] byte_at(bit [31:0] addr);
    return data[8*addr[1:0] +: 8];
  endfunction

  function bit absorbed();
    if (join_to == null) return 0;
    foreach (join_via[k]) if (!join_via[k].on()) return 0;
    return 1;
  endfunction

  function bit merge_open();
    foreach (join_via[k]) if (join_via[k].choice < 0) return 1;
    foreach (joiners[k]) if (joiners[k].merge_open()) return 1;
    return 0;
  endfunction

  function bit [3:0] merged_mask();
    bit [3:0] m = mask;
    foreach (joiners[k]) if (!joiners[k].gone && joiners[k].absorbed()) m |= joiners[k].merged_mask();
    return m;
  endfunction

  // An injection armed for any store of the merge may go to its write
  function crw_synset merged_inj();
    crw_synset s = inj;
    foreach (joiners[k]) begin
      crw_synset j;
      if (joiners[k].gone || !joiners[k].absorbed()) continue;
      j = joiners[k].merged_inj();
      if (j != crw_synset'(1)) s = (s == crw_synset'(1)) ? j : (s | j);
    end
    return s;
  endfunction
endclass

class crw_obs;
  crw_write rec;
  longint   seq;
  longint   own_seq;
  longint   own_last;
endclass

// One event in an agent's view of one byte: a write it read or made, known
// to lie between low and high in the order of its word. Hart events are
// keyed by program order, DMA events by their time span.
class crw_seen;
  longint   key;
  longint   start;
  longint   stop;
  crw_write low;
  crw_write high;
endclass

// Bytes of one read and the writes each came from, null where undecided
class crw_read;
  int        who;
  bit [31:0] addr[$];
  crw_write  low[$];
  crw_write  high[$];
  bit        narrowed;
  bit        undecided;

  function void add(bit [31:0] a, crw_write first, crw_write last);
    addr.push_back(a);
    low.push_back(first);
    high.push_back(last);
    if (first == null) undecided = 1;
    else if (first != last) narrowed = 1;
  endfunction
endclass

class crw_fence_rec;
  longint seq;
  bit     loads_before;
  crw_op  older[$];
endclass

// ---------------------------------------------------------------- model
class crw_ref_model;
  localparam int AMO_WHY = 6;

  crw_pmp_model pmp[2];
  crw_ecc_model ecc;

  crw_write     hist[bit [31:0]][$];
  crw_write     by_agent[3][$];
  longint       bound_seq[3][$];
  longint       bound_t[3][$];
  crw_write     pending[2][longint][$];
  longint       barriers[2][$];
  crw_fence_rec fences[2][$];
  crw_op        loads[2][$];
  crw_op        atomics[2][$];
  crw_op        acquires[2][$];
  crw_obs       obs[2][bit [31:0]];
  crw_obs       unretired[2][bit [31:0]][$];
  longint       retired_seq[2] = '{-1, -1};
  crw_write     init_rec;
  int           init_data_done[bit [31:0]];
  crw_write     resv_kills[$];
  crw_write     last_store[2][$];
  crw_merge     last_merges[2][$];
  bit [31:0]    read_may_words[$];
  bit [31:0]    read_sure_words[$];

  bit           resv_valid[2];
  bit [31:0]    resv_granule[2];
  longint       resv_rmin[2];
  longint       resv_rmax[2];

  int           next_id;
  longint       dma_beat;
  int           hist_cap = 64;
  bit           misaligned_first = 1;

  // write order per word
  crw_seen      hart_view[2][bit [31:0]][$];
  crw_seen      dma_view[bit [31:0]][$];
  crw_read      unretired_reads[2][longint];
  crw_write     last_write[3][bit [31:0]];
  int           view_cap = 12;
  int           stamp;
  bit           order_report = 1;
  int           ctx_who;
  int           ctx_tag;
  string        ctx_op;

  // unique write values
  bit [7:0]     next_byte[bit [31:0]];
  bit [7:0]     byte_step[bit [31:0]];

  // AMOs cut by reset
  crw_write     cut_amos[$];
  longint       max_cut_words = 4096;
  int           cuts_exact;
  int           cuts_open;
  int           amo_links;

  // statistics
  int           loads_checked;
  int           forwarded;
  int           ambiguous;
  int           sc_exact;
  int           reads_identified;
  int           reads_narrowed;
  int           reads_undecided;
  int           order_checks;
  int           order_errors;

  function new();
    pmp[0]   = new();
    pmp[1]   = new();
    ecc      = new();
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
      if (tmin < CRW_NEVER) open_bound(agent, aseq, tmax);
    end
    return w;
  endfunction

  function void remove_write(crw_write w);
    w.gone = 1;
    for (int b = 0; b < 4; b++) begin
      if (w.mask[b]) begin
        bit [31:0] a = w.waddr + b;
        if (hist.exists(a)) begin
          for (int k = hist[a].size() - 1; k >= 0; k--) begin
            if (hist[a][k] == w) begin
              hist[a].delete(k);
              break;
            end
          end
        end
      end
    end
    if (w.agent < 3) begin
      for (int k = by_agent[w.agent].size() - 1; k >= 0; k--) begin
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

  // Barriers are kept in increasing order
  function void add_barrier(int hart, longint seq);
    int i = barriers[hart].size();
    while (i > 0 && barriers[hart][i-1] > seq) i--;
    barriers[hart].insert(i, seq);
  endfunction

  function longint last_barrier_below(int hart, longint seq);
    int lo = 0;
    int hi = barriers[hart].size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (barriers[hart][mid] < seq) lo = mid + 1;
      else hi = mid;
    end
    if (lo == 0 || barriers[hart][lo-1] < -1) return -1;
    return barriers[hart][lo-1];
  endfunction

  // A write seen at edge m was granted before m. Older writes of the same
  // agent were granted no later, except the other half of a 64-bit word that
  // may have been merged into the same entry or beat.
  function void tighten(crw_write w, longint m);
    longint floor;
    longint kept;
    if (w.maybe || w.agent > 2 || m >= w.tmax) return;
    w.tmax = m;
    floor = bound_floor(w.agent, m);
    kept  = w.aseq;
    for (int i = by_agent[w.agent].size() - 1; i >= 0; i--) begin
      crw_write r = by_agent[w.agent][i];
      if (r.aseq < floor) break;
      if (r.aseq >= w.aseq || r.maybe || r.tmax <= m || r.tmin >= CRW_NEVER) continue;
      if (w.agent != CRW_DMA && r.waddr[31:3] == w.waddr[31:3] && r.waddr[2] != w.waddr[2] &&
          r.aseq > last_barrier_below(w.agent, w.aseq)) begin
        if (r.aseq < kept) kept = r.aseq;
        continue;
      end
      r.tmax = m;
    end
    add_bound(w.agent, kept, m);
  endfunction

  function void tighten_older(int hart, longint seq, longint m);
    longint floor = bound_floor(hart, m);
    for (int i = by_agent[hart].size() - 1; i >= 0; i--) begin
      crw_write r = by_agent[hart][i];
      if (r.aseq < floor) break;
      if (r.aseq < seq && !r.maybe && r.tmax > m && r.tmin < CRW_NEVER) r.tmax = m;
    end
    add_bound(hart, seq, m);
  endfunction

  // ------------------------------------------------------------- tightening bounds
  // Each pair (bound_seq, bound_t) states that every committed write of the
  // agent older than bound_seq has tmax at most bound_t. A scan for bound m
  // stops at the highest such seq with bound_t <= m, because every write
  // below it is skipped anyway.
  function longint bound_floor(int agent, longint m);
    longint floor = -(64'sd1 << 62);
    for (int k = 0; k < bound_seq[agent].size(); k++)
      if (bound_t[agent][k] <= m && bound_seq[agent][k] > floor) floor = bound_seq[agent][k];
    return floor;
  endfunction

  function void add_bound(int agent, longint seq, longint m);
    for (int k = 0; k < bound_seq[agent].size(); k++) if (bound_seq[agent][k] >= seq && bound_t[agent][k] <= m) return;
    for (int k = bound_seq[agent].size() - 1; k >= 0; k--) begin
      if (bound_seq[agent][k] <= seq && bound_t[agent][k] >= m) begin
        bound_seq[agent].delete(k);
        bound_t[agent].delete(k);
      end
    end
    bound_seq[agent].push_back(seq);
    bound_t[agent].push_back(m);
    if (bound_seq[agent].size() > 16) begin
      void'(bound_seq[agent].pop_front());
      void'(bound_t[agent].pop_front());
    end
  endfunction

  // A write committed below a bound with a later tmax moves the bound down
  // to it
  function void open_bound(int agent, longint aseq, longint tmax);
    for (int k = 0; k < bound_seq[agent].size(); k++)
      if (bound_seq[agent][k] > aseq && bound_t[agent][k] < tmax) bound_seq[agent][k] = aseq;
  endfunction

  // ------------------------------------------------------------- byte check
  // who is 0 or 1 for a hart, 5 for a DMA read. Returns 1 when the byte is
  // allowed and appends the allowed values to allowed.
  function bit check_byte(int who, longint seq, bit [31:0] addr, bit [7:0] seen, logic [7:0] seen4,
                          longint rmin, longint rmax, output string allowed, output crw_write low,
                          output crw_write high);
    crw_write own;
    crw_write cand[$];
    crw_write hit[$];
    bit       any_hit;
    bit       dup[int];

    low  = null;
    high = null;
    candidates(who, seq, addr, rmin, rmax, cand, own);

    allowed = "";
    any_hit = 0;
    foreach (cand[k]) begin
      crw_write w = cand[k];
      if (w.any) begin
        any_hit = 1;
        if (allowed != "") allowed = {allowed, "|"};
        allowed = {allowed, "xx"};
        if (!$isunknown(seen4)) hit.push_back(w);
      end else if (w.alts.size() > 0) begin
        bit matched = 0;
        foreach (w.alts[j]) begin
          bit [7:0] v = w.alts[j][8*addr[1:0] +: 8];
          if (!dup.exists(v)) begin
            dup[v] = 1;
            if (allowed != "") allowed = {allowed, "|"};
            allowed = {allowed, $sformatf("%02h", v)};
          end
          if (seen4 === v) matched = 1;
        end
        if (matched) hit.push_back(w);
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
    amo_run(hit, addr, low, high);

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

  // Writes whose bytes a read of addr by who in [rmin, rmax] may return
  function void candidates(int who, longint seq, bit [31:0] addr, longint rmin, longint rmax,
                           ref crw_write cand[$], output crw_write own);
    crw_write q[$];
    crw_obs   prior;
    longint   own_tmin;
    longint   bound;
    longint   latest[3];

    own = null;
    init_materialize({addr[31:2], 2'b00});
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
                           longint rmin, longint rmax, output string expected, input crw_read rd);
    bit ok = 1;
    expected = "";
    rd.who = who;
    for (int i = size - 1; i >= 0; i--) begin
      string    s;
      crw_write low;
      crw_write high;
      if (!check_byte(who, seq, addr + i, seen[8*i +: 8], seen[8*i +: 8], rmin, rmax, s, low, high)) ok = 0;
      expected = {expected, "{", s, "}"};
      rd.add(addr + i, low, high);
    end
    return ok;
  endfunction

  // ------------------------------------------------------------- unique write values
  // Each byte address steps through all 256 values from a random start with
  // an odd stride, so no two of its last 256 writes carry the same byte.
  function bit [7:0] fresh_byte(bit [31:0] addr);
    if (!next_byte.exists(addr)) begin
      next_byte[addr] = 8'($urandom());
      byte_step[addr] = 8'($urandom()) | 8'h01;
    end
    fresh_byte = next_byte[addr];
    next_byte[addr] += byte_step[addr];
  endfunction

  // Register value of a store of size bytes at addr, low bytes first
  function bit [31:0] fresh_value(bit [31:0] addr, int size);
    bit [31:0] v = $urandom();
    for (int i = 0; i < size; i++) v[8*i +: 8] = fresh_byte(addr + i);
    return v;
  endfunction

  // ------------------------------------------------------------- write order
  // With unique values a byte matches more than one write only where AMOs
  // left the value they read. When the matches are such a run of AMOs over
  // one write, the byte came from one of them, and they lie in order between
  // the first and the last. Anything else stays undecided. A write cut by
  // reset counts once its value is seen alone, since it was then performed.
  function void amo_run(crw_write hit[$], bit [31:0] addr, output crw_write low, output crw_write high);
    crw_write cur;
    low  = null;
    high = null;
    foreach (hit[k]) if ((hit[k].any && hit[k] != init_rec) || (hit[k].maybe && hit.size() > 1)) return;
    foreach (hit[k]) begin
      bit follows = 0;
      foreach (hit[j]) if (hit[k].read_src[addr[1:0]] == hit[j]) follows = 1;
      if (!follows) begin
        if (low != null) begin
          low = null;
          return;
        end
        low = hit[k];
      end
    end
    if (low == null) return;
    cur = low;
    for (int n = 1; n < hit.size(); n++) begin
      crw_write next = null;
      foreach (hit[j]) if (hit[j].read_src[addr[1:0]] == cur) next = hit[j];
      if (next == null) begin
        low = null;
        return;
      end
      cur = next;
    end
    high = cur;
  endfunction

  function string write_name(crw_write w);
    string who;
    if (w == init_rec) return "initial value";
    case (w.agent)
      0, 1:    who = $sformatf("h%0d seq", w.agent);
      CRW_DMA: who = "dma beat";
      3:       who = "backdoor or initialization";
      default: who = "cut write";
    endcase
    return $sformatf("%s %0d 0x%08h/%b", who, w.aseq, w.data, w.mask);
  endfunction

  function string why_name(int why);
    case (why)
      0, 1:    return $sformatf("h%0d saw", why);
      CRW_DMA: return "dma saw";
      3, 4:    return $sformatf("h%0d wrote", why - 3);
      AMO_WHY: return "amo read";
      default: return "dma wrote";
    endcase
  endfunction

  // An AMO's write directly follows the write it read, because its write
  // grant works on the word as every earlier write left it, also one
  // granted after its fill. The two are one place in the order, so the
  // search steps between them freely.
  function bit reaches(crw_write from, crw_write to);
    crw_write frontier[$];
    stamp++;
    from.visit = stamp;
    from.via   = null;
    frontier.push_back(from);
    while (frontier.size() > 0) begin
      crw_write x = frontier.pop_back();
      crw_write step[$];
      int       why[$];
      if (x == to) return 1;
      foreach (x.later[id]) begin
        step.push_back(x.later[id]);
        why.push_back(x.later_why[id]);
      end
      if (x.amo_next != null) begin
        step.push_back(x.amo_next);
        why.push_back(AMO_WHY);
      end
      if (x.amo_src != null) begin
        step.push_back(x.amo_src);
        why.push_back(AMO_WHY);
      end
      foreach (step[k]) begin
        crw_write y = step[k];
        if (y.visit != stamp) begin
          y.visit   = stamp;
          y.via     = x;
          y.via_why = why[k];
          frontier.push_back(y);
        end
      end
    end
    return 0;
  endfunction

  // 1 when from leads to to along AMOs that each read the one before
  function bit amo_chain(crw_write from, crw_write to);
    crw_write x = from;
    from.via = null;
    while (x.amo_next != null) begin
      x.amo_next.via     = x;
      x.amo_next.via_why = AMO_WHY;
      x = x.amo_next;
      if (x == to) return 1;
    end
    return 0;
  endfunction

  // Links the write a of an AMO to the write w it read in all four bytes
  function void amo_follows(crw_write w, crw_write a);
    if (w == null || w == init_rec || w.maybe || a.maybe) return;
    order_checks++;
    if (w.amo_next != null && w.amo_next != a) begin
      order_errors++;
      if (order_report)
        crw_log::fail("two AMOs read one write", ctx_who, ctx_tag, ctx_op, w.waddr,
                      "one AMO directly after each write",
                      $sformatf("%s read by %s and %s", write_name(w), write_name(w.amo_next), write_name(a)));
      return;
    end
    w.amo_next = a;
    a.amo_src  = w;
    amo_links++;
  endfunction

  // The cycle is the path from v to u that reaches() left, closed by u -> v
  function void order_fail(crw_write u, crw_write v, int why);
    crw_write path[$];
    int       label[$];
    bit       observers[int];
    string    seen;
    string    what;
    crw_write x = u;
    path.push_front(x);
    while (x != v) begin
      label.push_front(x.via_why);
      x = x.via;
      path.push_front(x);
    end
    label.push_back(why);
    seen = write_name(v);
    foreach (label[i]) begin
      if (label[i] < 3) observers[label[i]] = 1;
      seen = {seen, " < (", why_name(label[i]), ") ", write_name(i + 1 < path.size() ? path[i + 1] : v)};
    end
    what = (observers.num() > 1) ? "write orders of agents cannot be joined" : "write order goes backwards";
    order_errors++;
    if (order_report)
      crw_log::fail(what, ctx_who, ctx_tag, ctx_op, u.waddr, "one order of the writes to the word", seen);
  endfunction

  // u is before v in the coherence order of their word
  function void order(crw_write u, crw_write v, int why);
    if (u == null || v == null || u == v || u == init_rec) return;
    if (v == init_rec) begin
      order_errors++;
      if (order_report)
        crw_log::fail("write order goes backwards", ctx_who, ctx_tag, ctx_op, u.waddr,
                      "one order of the writes to the word",
                      $sformatf("%s < (%s) initial value", write_name(u), why_name(why)));
      return;
    end
    if (u.later.exists(v.id)) return;
    order_checks++;
    if (amo_chain(u, v)) return;
    if (amo_chain(v, u)) begin
      order_fail(u, v, why);
      return;
    end
    if (reaches(v, u)) begin
      order_fail(u, v, why);
      return;
    end
    u.later[v.id]     = v;
    u.later_why[v.id] = why;
  endfunction

  // Hart view of a byte, in program order
  function void see_hart(int hart, bit [31:0] addr, longint key, crw_write low, crw_write high);
    int      i;
    crw_seen e = new();
    if (!hart_view[hart].exists(addr)) hart_view[hart][addr] = {};
    i      = hart_view[hart][addr].size();
    e.key  = key;
    e.low  = low;
    e.high = high;
    while (i > 0 && hart_view[hart][addr][i-1].key > key) i--;
    if (i > 0) order(hart_view[hart][addr][i-1].low, high, hart);
    if (i < hart_view[hart][addr].size()) order(low, hart_view[hart][addr][i].high, hart);
    hart_view[hart][addr].insert(i, e);
    if (hart_view[hart][addr].size() > view_cap) void'(hart_view[hart][addr].pop_front());
  endfunction

  // DMA view of a byte. Only events whose spans do not overlap are ordered,
  // because a read and a write in flight to one address may go either way.
  function void see_dma(bit [31:0] addr, crw_write low, crw_write high, longint start, longint stop);
    crw_seen e = new();
    e.start = start;
    e.stop  = stop;
    e.low   = low;
    e.high  = high;
    if (!dma_view.exists(addr)) dma_view[addr] = {};
    for (int k = 0; k < dma_view[addr].size(); k++)
      if (dma_view[addr][k].stop < start) order(dma_view[addr][k].low, high, CRW_DMA);
    dma_view[addr].push_back(e);
    if (dma_view[addr].size() > view_cap) void'(dma_view[addr].pop_front());
  endfunction

  // Bytes of one word come from one bank read, so a write seen in one byte
  // is at or before the write seen in every other byte it covers. Bytes
  // that may have been forwarded from the reader's own stores are left out.
  function void same_read(crw_read rd, int why);
    foreach (rd.addr[i]) begin
      crw_write u = rd.low[i];
      crw_write w = rd.high[i];
      if (u == null || u == init_rec || u.agent == rd.who || w.agent == rd.who) continue;
      foreach (rd.addr[j]) begin
        crw_write v = rd.high[j];
        bit [1:0] b = rd.addr[j][1:0];
        if (j == i || v == null || v.agent == rd.who || rd.low[j].agent == rd.who) continue;
        if (rd.addr[j][31:2] == rd.addr[i][31:2] && u.mask[b] && w.mask[b]) order(u, v, why);
      end
    end
  endfunction

  function void count_read(crw_read rd);
    if (rd.undecided) reads_undecided++;
    else if (rd.narrowed) reads_narrowed++;
    else reads_identified++;
  endfunction

  function void note_read(int hart, crw_read rd, longint seq);
    count_read(rd);
    foreach (rd.addr[i]) if (rd.low[i] != null) see_hart(hart, rd.addr[i], 2 * seq, rd.low[i], rd.high[i]);
    same_read(rd, hart);
  endfunction

  function void note_dma_read(crw_read rd, longint start, longint stop);
    ctx_who = CRW_DMA;
    ctx_tag = 0;
    ctx_op  = "axi-read";
    count_read(rd);
    foreach (rd.addr[i]) if (rd.low[i] != null) see_dma(rd.addr[i], rd.low[i], rd.high[i], start, stop);
    same_read(rd, CRW_DMA);
  endfunction

  // A write joins its agent's order of the word and the agent's view of
  // each byte it covers
  function void note_write(int agent, crw_write rec, longint key, longint start, longint stop);
    crw_write last;
    if (rec.maybe) return;
    // A write that reset may have dropped is no step in the agent's order
    if (last_write[agent].exists(rec.waddr)) begin
      last = last_write[agent][rec.waddr];
      if (last.maybe) ;
      else if (last.aseq < rec.aseq) order(last, rec, 3 + agent);
      else order(rec, last, 3 + agent);
    end
    if (last == null || last.maybe || last.aseq < rec.aseq) last_write[agent][rec.waddr] = rec;
    for (int b = 0; b < 4; b++) begin
      if (!rec.mask[b]) continue;
      if (agent == CRW_DMA) see_dma(rec.waddr + b, rec, rec, start, stop);
      else see_hart(agent, rec.waddr + b, key, rec, rec);
    end
  endfunction

  function void set_context(int who, crw_op o);
    ctx_who = who;
    ctx_tag = o.tag;
    ctx_op  = o.name();
  endfunction

  function string order_summary();
    return $sformatf({"model order: %0d reads identified, %0d narrowed to an AMO and the write it read, ",
                      "%0d not decided, %0d order checks, %0d order errors"},
                     reads_identified, reads_narrowed, reads_undecided, order_checks, order_errors);
  endfunction

  // ------------------------------------------------------------- hart events
  function void on_issue(int hart, crw_op o, longint t);
    crw_write made[$];
    expect_fault(hart, o, o.exp_fault, o.exp_cause);
    if (crw_is_load(o.op) || o.op == CRW_OP_LR) loads[hart].push_back(o);
    if (crw_is_store(o.op) && !o.exp_fault) begin
      add_range(hart, o.seq, o.addr, crw_size(o.op), o.sdata, CRW_NEVER, CRW_NEVER, made);
      pending[hart][o.seq] = made;

      // A partial word may be filled from C2, before its commit, so its
      // read joins the ECC state now.
      foreach (made[i]) begin
        if (made[i].mask == 4'hf) continue;
        made[i].fill_lo = t + 2;
        if (ecc.dirty(made[i].waddr)) ecc.add_fill(hart, made[i]);
      end
    end
    if (crw_is_fence(o.op)) begin
      bit [3:0] pred = (o.op == CRW_OP_FENCE_TSO) ? 4'b0011 : o.pred;
      bit [3:0] succ = (o.op == CRW_OP_FENCE_TSO) ? 4'b0011 : o.succ;
      if (pred[CRW_FENCE_W_BIT]) begin
        tighten_older(hart, o.seq, t - 1);
        add_barrier(hart, o.seq);
      end
      // Older LR, SC and AMO are granted before the barrier ends, whatever
      // the predecessor set, so a load behind it reads after their grant.
      if (succ[CRW_FENCE_R_BIT]) begin
        crw_fence_rec f = new();
        f.seq = o.seq;
        for (int i = 0; i < loads[hart].size(); i++)
          if (loads[hart][i].seq < o.seq && (pred[CRW_FENCE_R_BIT] || loads[hart][i].op == CRW_OP_LR))
            f.older.push_back(loads[hart][i]);
        for (int i = 0; i < atomics[hart].size(); i++) if (atomics[hart][i].seq < o.seq) f.older.push_back(atomics[hart][i]);
        if (f.older.size() > 0) fences[hart].push_back(f);
      end
    end
    if (o.op == CRW_OP_SC || crw_is_amo(o.op)) atomics[hart].push_back(o);
    if (crw_is_atomic(o.op) && o.aq) acquires[hart].push_back(o);
  endfunction

  function void on_commit(int hart, crw_op o, longint t);
    if (pending[hart].exists(o.seq)) begin
      set_context(hart, o);
      for (int i = 0; i < pending[hart][o.seq].size(); i++) begin
        pending[hart][o.seq][i].tmin = t;
        open_bound(hart, pending[hart][o.seq][i].aseq, pending[hart][o.seq][i].tmax);
        note_write(hart, pending[hart][o.seq][i], 2 * o.seq + 1, 0, 0);
      end
      join_previous(hart, pending[hart][o.seq], t);
      foreach (pending[hart][o.seq][i])
        ecc_note_write(pending[hart][o.seq][i], (pending[hart][o.seq][i].mask == 4'hf) ? CRW_EV_WHOLE : CRW_EV_PART,
                       hart);
      last_store[hart] = pending[hart][o.seq];
      pending[hart].delete(o.seq);
    end else if (crw_is_store(o.op) || crw_is_atomic(o.op)) begin
      last_store[hart].delete();
      last_merges[hart].delete();
    end
  endfunction

  // ------------------------------------------------------------- store merges
  // A plain store joins the write of the previous store of its hart in the
  // same 64-bit word at its commit in t, unless an LR, SC or AMO lies between
  // them or a part of that write was granted by t. The grant is known only
  // as a window, so the merge may stay open. It matters only for the ECC
  // state, so it is left separate on a word without bank errors.
  function void join_previous(int hart, crw_write made[$], longint t);
    crw_merge  made_merges[$];
    bit [28:0] dwords[$];
    foreach (made[i]) begin
      bit known = 0;
      made[i].early = t + 1;
      foreach (dwords[d]) if (dwords[d] == made[i].waddr[31:3]) known = 1;
      if (!known) dwords.push_back(made[i].waddr[31:3]);
    end

    foreach (dwords[d]) begin
      crw_merge m = new();
      bit       granted = 0;
      bit       dirty = 0;
      longint   early = CRW_NEVER;
      m.t = t;
      foreach (last_store[hart][i])
        if (!last_store[hart][i].gone && last_store[hart][i].waddr[31:3] == dwords[d]) m.into.push_back(last_store[hart][i]);
      if (m.into.size() == 0) continue;
      foreach (made[i]) if (made[i].waddr[31:3] == dwords[d]) m.from.push_back(made[i]);
      foreach (m.into[k]) begin
        if (!m.into[k].maybe && m.into[k].tmax < t) granted = 1;
        if (m.into[k].early < early) early = m.into[k].early;
        if (ecc.dirty(m.into[k].waddr)) dirty = 1;
      end
      if (granted) continue;
      if (early > t) m.choice = 1;
      else if (!dirty) m.choice = 0;
      foreach (last_merges[hart][k]) if (last_merges[hart][k].from[0].waddr[31:3] == dwords[d]) m.up = last_merges[hart][k];

      // the record of the same word in the earlier write, which may itself
      // have joined a still earlier one
      foreach (m.from[i]) begin
        crw_write f = m.from[i];
        crw_write target = null;
        crw_merge via[$];
        crw_merge at = m;
        via.delete();
        via.push_back(m);
        if (m.choice != 0 && early < f.early) f.early = early;
        while (at != null && target == null) begin
          foreach (at.into[k]) if (at.into[k].waddr == f.waddr && !at.into[k].gone) target = at.into[k];
          if (target == null) begin
            at = at.up;
            if (at != null) via.push_back(at);
          end
        end
        if (target != null && m.choice != 0) begin
          f.join_to  = target;
          f.join_via = via;
          target.joiners.push_back(f);
        end
      end
      if (m.choice < 0) ecc.add_merge(m);
      if (m.choice != 0) made_merges.push_back(m);
    end
    last_merges[hart] = made_merges;
  endfunction

  function void on_squash(int hart, longint from_seq);
    longint drop[$];
    longint s;
    if (pending[hart].first(s)) do if (s >= from_seq) drop.push_back(s); while (pending[hart].next(s));
    foreach (drop[i]) begin
      for (int k = 0; k < pending[hart][drop[i]].size(); k++) begin
        crw_write w = pending[hart][drop[i]][k];
        if (w.fill_lo < CRW_NEVER) w.fill_hi = crw_log::now;
        remove_write(w);
      end
      pending[hart].delete(drop[i]);
    end
    for (int i = fences[hart].size() - 1; i >= 0; i--) if (fences[hart][i].seq >= from_seq) fences[hart].delete(i);
    for (int i = acquires[hart].size() - 1; i >= 0; i--) if (acquires[hart][i].seq >= from_seq) acquires[hart].delete(i);
    for (int i = atomics[hart].size() - 1; i >= 0; i--) if (atomics[hart][i].seq >= from_seq) atomics[hart].delete(i);
    for (int i = loads[hart].size() - 1; i >= 0; i--) if (loads[hart][i].seq >= from_seq) loads[hart].delete(i);
    begin
      longint gone[$];
      longint k;
      if (unretired_reads[hart].first(k)) do if (k >= from_seq) gone.push_back(k); while (unretired_reads[hart].next(k));
      foreach (gone[i]) unretired_reads[hart].delete(gone[i]);
    end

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

  // Earliest edge at which a load may read, from FENCE and aq barriers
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

  // A read joins the write order once it retires, so a squashed load never
  // binds anything
  function void retire_load(int hart, crw_op o);
    if (unretired_reads[hart].exists(o.seq)) begin
      set_context(hart, o);
      note_read(hart, unretired_reads[hart][o.seq], o.seq);
      unretired_reads[hart].delete(o.seq);
    end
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
    bit    ecc_fault;
    string why;
    longint rmin;
    longint rmax = t - 2;
    int     size = crw_size(o.op);
    expected = "";
    seen = $sformatf("data 0x%08h fault %0d cause %0d", o.rsp_data, o.rsp_fault, o.rsp_cause);
    for (int i = atomics[hart].size() - 1; i >= 0; i--) if (atomics[hart][i] == o) atomics[hart].delete(i);

    // bank errors of the words read
    if (!o.exp_fault && crw_reads_mem(o.op)) begin
      bit       may;
      bit       must;
      bit [3:0] cause = crw_is_amo(o.op) ? CRW_CAUSE_ST_ACC : CRW_CAUSE_LD_ACC;
      if (crw_is_load(o.op)) rmin = read_floor(hart, o, why);
      else if (o.op == CRW_OP_LR) rmin = rmax;
      else rmin = o.t_commit + 1;
      ecc_read(hart, o, rmin, rmax, t, may, must);
      if (may && ecc.merges.size() > 0)
        ecc.pin_read(read_may_words, read_sure_words, rmin, rmax, o.rsp_fault === 1'b1 && o.rsp_cause === cause);
      if (may && o.rsp_fault === 1'b1 && o.rsp_cause === cause) begin
        o.exp_fault = 1;
        o.exp_cause = cause;
        ecc_fault   = 1;
        ecc.faults_seen++;
      end else if (must && o.rsp_fault !== 1'b1) begin
        expected = $sformatf("fault cause %0d (uncorrectable word)", cause);
        return 0;
      end
      if (must) ecc.faults_required++;
    end

    if (o.rsp_fault !== o.exp_fault || (o.exp_fault && o.rsp_cause !== o.exp_cause)) begin
      expected = o.exp_fault ? $sformatf("fault cause %0d", o.exp_cause) : "no fault";
      return 0;
    end
    if (o.exp_fault) begin
      expected = "fault data 0";
      if (o.rsp_data !== 0) return 0;

      // The reservation of an LR with a bank error ends at once, and an AMO
      // over one writes nothing but still clears the other reservation.
      if (ecc_fault && o.op == CRW_OP_LR) resv_valid[hart] = 0;
      if (ecc_fault && crw_is_amo(o.op)) begin
        crw_write k = new();
        k.agent = hart;
        k.waddr = {o.addr[31:2], 2'b00};
        k.tmin  = o.t_commit;
        k.tmax  = t - 2;
        resv_kills.push_back(k);
        if (resv_kills.size() > 64) void'(resv_kills.pop_front());
      end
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
      crw_read     rd = new();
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
      if (!check_bytes(hart, o.seq, o.addr, size, raw, rmin, rmax, expected, rd)) ok = 0;
      unretired_reads[hart][o.seq] = rd;
      if (!ok) expected = {"bytes ", expected, " extended"};
      return ok;
    end

    // atomics perform at the store-buffer head, so every older own store is done
    tighten_older(hart, o.seq, t - 3);
    add_barrier(hart, o.seq);
    rmin = o.t_commit;

    if (o.op == CRW_OP_LR) begin
      bit      ok;
      crw_read rd = new();
      loads_checked++;
      ok = check_bytes(hart, o.seq, o.addr, 4, o.rsp_data, rmin, rmax, expected, rd);
      unretired_reads[hart][o.seq] = rd;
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
        foreach (resv_kills[k]) begin
          crw_write w = resv_kills[k];
          if (w.agent != hart && w.waddr[31:3] == o.addr[31:3]) begin
            if (w.tmin > resv_rmax[hart] && w.tmax < rmin) must_fail = 1;
            if (w.tmin <= rmax && w.tmax >= resv_rmin[hart]) may_fail = 1;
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
      if (o.rsp_data === 0) begin
        add_range(hart, o.seq, o.addr, 4, o.sdata, o.t_commit, t - 1, made);
        foreach (made[i]) ecc_note_write(made[i], CRW_EV_WHOLE, hart);
        set_context(hart, o);
        foreach (made[i]) note_write(hart, made[i], 2 * o.seq + 1, 0, 0);
      end
      return 1;
    end

    // The AMO's write is known from the value it read, and follows that read
    // in the hart's view
    if (crw_is_amo(o.op)) begin
      bit       ok;
      crw_write made[$];
      crw_read  rd = new();
      loads_checked++;
      ok = check_bytes(hart, o.seq, o.addr, 4, o.rsp_data, rmin, rmax, expected, rd);
      add_range(hart, o.seq, o.addr, 4, crw_amo_apply(o.op, o.rsp_data, o.sdata), o.t_commit, t - 1, made);
      foreach (made[i]) ecc_note_write(made[i], CRW_EV_WHOLE, hart);
      foreach (made[m])
        foreach (rd.addr[i]) if (rd.low[i] != null && rd.low[i] == rd.high[i]) made[m].read_src[rd.addr[i][1:0]] = rd.low[i];
      set_context(hart, o);
      if (made.size() == 1 && rd.addr.size() == 4 && rd.low[0] != null) begin
        bit whole = 1;
        foreach (rd.addr[i]) if (rd.low[i] != rd.low[0] || rd.high[i] != rd.low[0]) whole = 0;
        if (whole) amo_follows(rd.low[0], made[0]);
      end
      note_read(hart, rd, o.seq);
      foreach (made[i]) note_write(hart, made[i], 2 * o.seq + 1, 0, 0);
      return ok;
    end
    return 1;
  endfunction

  // ------------------------------------------------------------- bank errors
  // A write joins the ECC state of its word when the word may hold an error
  // or the write may carry an injected flip.
  function void ecc_note_write(crw_write rec, int what, int hart);
    bit        poison = 0;
    bit        ce = 0;
    bit        known = 0;
    rec.ecc_what = what;
    if (what != CRW_EV_WHOLE && ecc.dirty(rec.waddr)) begin
      bit        exact;
      crw_synset set = ecc.state(rec.waddr, rec.fill_from(), CRW_NEVER, exact);
      poison = crw_ecc_model::has_kind(set, CRW_ECC_UE);
      ce     = crw_ecc_model::has_kind(set, CRW_ECC_CE);
      known  = 1;
    end
    if (hart >= 0) rec.inj = ecc.offer(hart, rec, poison);
    if (rec.inj != crw_synset'(1) || ecc.dirty(rec.waddr)) ecc_event(rec);
    if (what == CRW_EV_PART && ecc.dirty(rec.waddr) && !rec.fill_noted)
      ecc.add_fill((rec.agent > 2) ? CRW_DMA : rec.agent, rec, known, ce);
  endfunction

  function void ecc_event(crw_write rec);
    if (rec.ecc_noted) return;
    rec.ecc_noted = 1;
    ecc.add_write(rec, rec.ecc_what);
  endfunction

  // Before a word first takes a backdoor change, the writes that may still
  // land on it join its ECC state.
  function void ecc_touch(bit [31:0] word, longint t);
    bit done[int];
    word = {word[31:2], 2'b00};
    if (ecc.dirty(word)) return;
    for (int b = 0; b < 4; b++) begin
      crw_write q[$];
      if (!hist.exists(word + b)) continue;
      q = hist[word + b];
      foreach (q[k]) begin
        crw_write w = q[k];
        if (!done.exists(w.id) && !w.gone && w.tmin >= CRW_NEVER && w.fill_lo < CRW_NEVER && !w.fill_noted) begin
          done[w.id] = 1;
          ecc.add_fill(w.agent, w);
        end
        if (done.exists(w.id) || w.gone || w.tmin >= CRW_NEVER || w.agent == 3) continue;
        if (!w.maybe && w.tmax < t - 2) continue;
        done[w.id] = 1;
        ecc_event(w);
        if (w.ecc_what == CRW_EV_PART) ecc.add_fill((w.agent > 2) ? CRW_DMA : w.agent, w);
      end
    end
  endfunction

  // Backdoor changes take effect between the edges that end cycles t and
  // t + 1, after every write granted in t.
  function void bd_write(bit [31:0] word, bit [38:0] cw, longint t);
    crw_write w;
    bit [6:0] syn = crw_ecc_code::syndrome(cw);
    word = {word[31:2], 2'b00};
    init_materialize(word);
    ecc_touch(word, t);
    w = add_write(3, 0, word, 4'hf, crw_ecc_code::correct(cw), t, t);
    if (crw_ecc_code::kind(syn) == CRW_ECC_UE) w.any = 1;
    ecc.on_set(word, syn, t);
    ecc.refill_writebacks(word, t);
  endfunction

  function void bd_flip(bit [31:0] word, int index, longint t);
    ecc_touch(word, t);
    ecc.on_flip(word, index, t);
    ecc.refill_writebacks(word, t);
  endfunction

  // Zero codeword of an initialization in every word, made when the word is
  // first looked at
  function void init_materialize(bit [31:0] word);
    int done = init_data_done.exists(word) ? init_data_done[word] : 0;
    if (done == ecc.init_start.size()) return;
    for (int k = done; k < ecc.init_start.size(); k++) begin
      bit       maybe;
      longint   t = ecc.init_row_time(k, word, maybe);
      crw_write w;
      if (t > crw_log::now) break;
      init_data_done[word] = k + 1;
      if (t < 0) continue;
      w = add_write(3, 0, word, 4'hf, 32'h0, t, t);
      if (maybe) begin
        w.maybe = 1;
        w.agent = 4;
      end
    end
  endfunction

  // Own write a byte of a load may be forwarded from, else null
  function crw_write own_write(int hart, longint seq, bit [31:0] addr);
    crw_write own = null;
    crw_write q[$];
    if (!hist.exists(addr)) return null;
    q = hist[addr];
    foreach (q[k]) begin
      crw_write w = q[k];
      if (w.agent == hart && w.aseq < seq && !w.maybe && (own == null || w.aseq > own.aseq)) own = w;
    end
    return own;
  endfunction

  // Whether a load, LR or AMO may or must fault for an uncorrectable word,
  // and the errors its reads found. A byte forwarded from the hart's own
  // buffered store does not come from the bank.
  function void ecc_read(int hart, crw_op o, longint rmin, longint rmax, longint t, output bit may, output bit must);
    int        size = crw_size(o.op);
    bit        sure_word[bit [31:0]];
    bit        any_word[bit [31:0]];
    crw_synset sets[bit [31:0]];
    may  = 0;
    must = 0;
    for (int i = 0; i < size; i++) begin
      bit [31:0] a = o.addr + i;
      bit [31:0] w = {a[31:2], 2'b00};
      crw_write  own = crw_is_load(o.op) ? own_write(hart, o.seq, a) : null;
      bit        sure_tcm = (own == null) || (!own.maybe && own.tmax < rmin);
      bit        may_tcm  = (own == null) || own.maybe || own.tmin < rmax;
      if (!sets.exists(w)) begin
        bit exact;
        sets[w] = ecc.dirty(w) ? ecc.state(w, rmin, rmax, exact) : crw_synset'(1);
        sure_word[w] = 0;
        any_word[w]  = 0;
      end
      if (may_tcm && crw_ecc_model::has_kind(sets[w], CRW_ECC_UE)) may = 1;
      if (sure_tcm && crw_ecc_model::only_kind(sets[w], CRW_ECC_UE)) must = 1;
      if (sure_tcm) sure_word[w] = 1;
      if (may_tcm) any_word[w] = 1;
    end

    // One read per word when the load answered in C2, else up to one per
    // cycle it waited, also for bytes taken from the store buffer. An AMO
    // reads its word in its fill, two or more cycles before its write.
    read_may_words.delete();
    read_sure_words.delete();
    foreach (sets[w]) begin
      if (any_word[w]) read_may_words.push_back(w);
      if (sure_word[w]) read_sure_words.push_back(w);
    end

    foreach (sets[w]) begin
      crw_ecc_find f;
      longint      lo = rmin;
      longint      hi = rmax;
      int          nmax = 1;
      if (sets[w] == crw_synset'(1)) continue;
      if (crw_is_amo(o.op)) hi = rmax - 2;
      else if (crw_is_load(o.op) && t - o.t_issue > 2) nmax = int'(rmax - rmin + 1);
      f = ecc.add_find(hart, w, sets[w], lo, hi, 1, 1, nmax);
    end
  endfunction

  // An initialization that a test started outside the CSR monitor, rows 0
  // to 4095 in cycles first to last
  function void ecc_init(longint first, longint last);
    foreach (ecc.init_start[k]) if (ecc.init_start[k] == first) return;
    ecc.init_start.push_back(first);
    ecc.init_last_row.push_back(int'(last - first));
  endfunction

  // An armed injection may go to a committed write not yet granted
  function void ecc_csr_write(int hart, bit [11:0] addr, bit [31:0] data, longint t);
    ecc.csr_write(hart, addr, data, t);
    if (addr != CRW_CSR_ECCINJ || !data[CRW_ECCINJ_ARM]) return;
    foreach (by_agent[hart][i]) begin
      crw_write w = by_agent[hart][i];
      bit       poison = 0;
      if (w.gone || w.maybe || w.tmin >= CRW_NEVER || w.ecc_what < 0) continue;
      if (w.tmax < CRW_NEVER && w.tmax <= t) continue;
      if (w.ecc_what != CRW_EV_WHOLE && ecc.dirty(w.waddr)) begin
        bit exact;
        poison = crw_ecc_model::has_kind(ecc.state(w.waddr, w.tmin, CRW_NEVER, exact), CRW_ECC_UE);
      end
      w.inj = ecc.offer(hart, w, poison);
      if (w.inj != crw_synset'(1)) ecc_event(w);
    end
  endfunction

  // ------------------------------------------------------------- DMA
  function void dma_write(bit [31:0] addr, bit [7:0] strb, bit [63:0] data, longint t, ref crw_write made[$]);
    bit [31:0] base = {addr[31:3], 3'b000};
    for (int h = 0; h < 2; h++) begin
      bit [3:0] m = strb[4*h +: 4];
      if (m != 0 && base + 4 * h < CRW_TCM_SIZE) begin
        made.push_back(add_write(CRW_DMA, dma_beat, base + 4 * h, m, data[32*h +: 32], t, CRW_NEVER));
        ecc_note_write(made[$], (m == 4'hf) ? CRW_EV_WHOLE : CRW_EV_PART, -1);
      end
    end
    dma_beat++;
  endfunction

  function void dma_write_done(crw_write made[$], bit [1:0] resp, longint t);
    ctx_who = CRW_DMA;
    ctx_tag = 0;
    ctx_op  = "axi-write";
    foreach (made[i]) begin
      if (resp != CRW_AXI_OKAY) remove_write(made[i]);
      else begin
        tighten(made[i], t - 1);
        note_write(CRW_DMA, made[i], 0, made[i].tmin, t);
      end
    end
  endfunction

  function bit dma_read_check(bit [31:0] addr, bit [7:0] lanes, bit [63:0] data, longint rmin, longint rmax,
                              output string expected);
    bit      ok = 1;
    crw_read rd = new();
    expected = "";
    rd.who = 5;
    for (int i = 7; i >= 0; i--) begin
      if (lanes[i]) begin
        string     s;
        crw_write  low;
        crw_write  high;
        bit [31:0] a = {addr[31:3], 3'b000} + i;
        if (!check_byte(5, 0, a, data[8*i +: 8], data[8*i +: 8], rmin, rmax, s, low, high)) ok = 0;
        expected = {expected, "{", s, "}"};
        rd.add(a, low, high);
      end
    end
    note_dma_read(rd, rmin, rmax);
    return ok;
  endfunction

  // ------------------------------------------------------------- reset
  // Called once cycle t + 1 has been sampled, t being r. Queues are emptied,
  // so a committed write not known to be performed may or may not have
  // reached its bank. A hart write committed in t + 1 is granted in t + 2 at
  // the earliest, so it is dropped for certain. It is marked as a cut write
  // as well, so that it leaves the views of the agents.
  function void on_reset(longint t);
    resolve_cuts();
    ecc.on_reset(t);
    for (int h = 0; h < 2; h++) begin
      longint drop[$];
      longint s;
      if (pending[h].first(s)) do drop.push_back(s); while (pending[h].next(s));
      foreach (drop[i]) begin
        for (int k = 0; k < pending[h][drop[i]].size(); k++) begin
          crw_write w = pending[h][drop[i]][k];
          if (w.fill_lo < CRW_NEVER) w.fill_hi = t + 1;
          remove_write(w);
        end
      end
      pending[h].delete();
      fences[h].delete();
      acquires[h].delete();
      atomics[h].delete();
      loads[h].delete();
      last_store[h].delete();
      last_merges[h].delete();
      resv_valid[h] = 0;

      // a load cut by reset binds nothing, like a squashed one
      begin
        bit [31:0] stale[$];
        foreach (obs[h][a]) if (obs[h][a].seq > retired_seq[h]) stale.push_back(a);
        foreach (stale[i]) obs[h].delete(stale[i]);
      end
      unretired[h].delete();
      unretired_reads[h].delete();
      pmp[h].reset();
    end
    for (int a = 0; a < 2; a++) begin
      for (int i = by_agent[a].size() - 1; i >= 0; i--) begin
        crw_write w = by_agent[a][i];
        if (w.tmax >= CRW_NEVER / 2 && w.tmin > t && w.tmin < CRW_NEVER) begin
          if (w.fill_lo < CRW_NEVER) w.fill_hi = t + 1;
          remove_write(w);
          w.maybe = 1;
          w.agent = 4;
        end
      end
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
    drop_cut_writes();
  endfunction

  // A write that reset may have dropped leaves every view, because a later
  // read of an older value is then no step backwards
  function void drop_cut_writes();
    bit [31:0] a;
    for (int h = 0; h < 2; h++) begin
      if (hart_view[h].first(a)) do begin
        for (int i = hart_view[h][a].size() - 1; i >= 0; i--)
          if (hart_view[h][a][i].low.maybe || hart_view[h][a][i].high.maybe) hart_view[h][a].delete(i);
      end while (hart_view[h].next(a));
    end
    if (dma_view.first(a)) do begin
      for (int i = dma_view[a].size() - 1; i >= 0; i--)
        if (dma_view[a][i].low.maybe || dma_view[a][i].high.maybe) dma_view[a].delete(i);
    end while (dma_view.next(a));
  endfunction

  // A committed SC or AMO dropped by reset may have been performed, whole.
  // An SC or swap writes its register value. Any other AMO writes its
  // function of the word it read, granted by cycle t at the latest, and its
  // values are worked out once both harts have reported their cuts.
  function void atomic_cut(int hart, crw_op o, longint t);
    crw_write made[$];
    if (o.op == CRW_OP_LR || o.exp_fault || o.t_commit > t) return;
    add_range(hart, o.seq, o.addr, 4, o.sdata, o.t_commit, CRW_NEVER, made);
    foreach (made[i]) begin
      remove_from_agent(made[i]);
      made[i].maybe = 1;
      made[i].agent = 4;
      ecc_note_write(made[i], (o.op == CRW_OP_SC) ? CRW_EV_WHOLE : CRW_EV_AMO, -1);
      if (o.op != CRW_OP_SC && o.op != CRW_OP_AMOSWAP) begin
        made[i].cut_op   = o;
        made[i].cut_hart = hart;
        made[i].cut_read = t;
        made[i].any      = 1;
        cut_amos.push_back(made[i]);
      end
    end
  endfunction

  // Every old word the cut AMO may have read, from the candidates of each of
  // its bytes, gives one value it may have written. A byte whose candidates
  // include an unknown value, or a cut AMO still unresolved, leaves the
  // whole value open, and so does a set over max_cut_words.
  function void resolve_cuts();
    foreach (cut_amos[i]) begin
      crw_write  w = cut_amos[i];
      crw_op     o = w.cut_op;
      bit [7:0]  lane[4][$];
      bit        open = 0;
      longint    words = 1;
      bit        seen_word[bit [31:0]];
      for (int b = 0; b < 4 && !open; b++) begin
        crw_write cand[$];
        crw_write own;
        bit       dup[int];
        candidates(w.cut_hart, o.seq, w.waddr + b, o.t_commit, w.cut_read, cand, own);
        foreach (cand[k]) begin
          crw_write c = cand[k];
          if (c == w) continue;
          if (c.any) open = 1;
          else if (c.alts.size() > 0) begin
            foreach (c.alts[j]) begin
              bit [7:0] v = c.alts[j][8*b +: 8];
              if (!dup.exists(v)) begin
                dup[v] = 1;
                lane[b].push_back(v);
              end
            end
          end else if (!dup.exists(c.byte_at(w.waddr + b))) begin
            dup[c.byte_at(w.waddr + b)] = 1;
            lane[b].push_back(c.byte_at(w.waddr + b));
          end
        end
        if (lane[b].size() == 0) open = 1;
        words *= lane[b].size();
      end
      if (open || words > max_cut_words) begin
        cuts_open++;
        continue;
      end
      for (longint n = 0; n < words; n++) begin
        bit [31:0] old;
        bit [31:0] value;
        longint    rest = n;
        for (int b = 0; b < 4; b++) begin
          old[8*b +: 8] = lane[b][rest % lane[b].size()];
          rest /= lane[b].size();
        end
        value = crw_amo_apply(o.op, old, o.sdata);
        if (!seen_word.exists(value)) begin
          seen_word[value] = 1;
          w.alts.push_back(value);
        end
      end
      w.any  = 0;
      w.data = w.alts[0];
      cuts_exact++;
    end
    cut_amos.delete();
  endfunction

  function void remove_from_agent(crw_write w);
    if (w.agent > 2) return;
    for (int k = by_agent[w.agent].size() - 1; k >= 0; k--) begin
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

// ---------------------------------------------------------------- drain plan of one hart
// Fill and write grants of a run of plain stores of one hart at banks that
// no other agent and no load of the hart requests, cycle by cycle by the
// rules of bank arbitration, pair write and fill-ahead (interface
// specification, section 5.6). Each part of a store within one 64-bit word
// takes a store-buffer entry.
class crw_drain_word;
  bit [31:0] addr;
  int        bank;
  bit [3:0]  mask;
  longint    ready;
  longint    fill  = -1;
  longint    write = -1;
  longint    held_since = -1;
  int        register = -1;
  bit        took_loaded;
  bit        second;
endclass

class crw_drain_entry;
  int            store;
  bit [28:0]     dword;
  longint        commit;
  longint        held_to;
  bit            empty;
  crw_drain_word words[$];

  function int left();
    int n = 0;
    foreach (words[k]) if (words[k].write < 0) n++;
    return n;
  endfunction

  function bit written();
    foreach (words[k]) if (words[k].write >= 0) return 1;
    return 0;
  endfunction
endclass

class crw_drain_store;
  bit [31:0]     addr;
  int            size;
  longint        issue;
  longint        commit;
  longint        held_to = -1;
  crw_drain_word words[$];

  function longint last_write();
    longint m = -1;
    foreach (words[k]) begin
      if (words[k].write < 0) return -1;
      if (words[k].write > m) m = words[k].write;
    end
    return m;
  endfunction
endclass

class crw_drain_plan;
  localparam int WINDOW    = 4;
  localparam int REGISTERS = 2;
  localparam int LIMIT     = 2000;

  crw_drain_store stores[$];
  crw_drain_entry entries[$];

  // Cycles in which another agent requests a bank, which keeps a second
  // off that bank
  bit             busy[longint][int];

  // Every fill grant, also a second fill of one word
  longint         fill_at[$];
  bit [31:0]      fill_addr[$];
  int             seconds;
  bit             finished;

  // Holder of each fill register of the hart, per bank
  crw_drain_word  holder[8][REGISTERS];

  // New holders that could take either of two free registers of which only
  // one held a fill. The specification leaves that choice open, so such a
  // plan is not exact and the test must not pass on it.
  int             undecided;

  // Cases of the ownership rules met by the plan, in cycles
  int             given_up_to_older;
  int             older_waiting;
  int             oldest_fill_wait;
  int             word_shared;
  int             word_merged;

  function int add(bit [31:0] addr, int size, longint issue, longint commit, longint held_to = -1);
    crw_drain_store s = new();
    s.addr    = addr;
    s.size    = size;
    s.issue   = issue;
    s.commit  = commit;
    s.held_to = held_to;
    for (int i = 0; i < size; i++) begin
      bit [31:0] a = addr + i;
      bit [31:0] w = {a[31:2], 2'b00};
      int        k = -1;
      foreach (s.words[j]) if (s.words[j].addr == w) k = j;
      if (k < 0) begin
        crw_drain_word x = new();
        x.addr  = w;
        x.bank  = w[4:2];
        x.ready = issue + 2;
        s.words.push_back(x);
        k = s.words.size() - 1;
      end
      s.words[k].mask[a[1:0]] = 1'b1;
    end
    stores.push_back(s);
    return stores.size() - 1;
  endfunction

  function crw_drain_word word(int i, bit [31:0] w);
    crw_drain_store s = stores[i];
    foreach (s.words[k]) if (s.words[k].addr == w) return s.words[k];
    return null;
  endfunction

  // Entries of a store at its acceptance, one per 64-bit word, lower first
  function void accept(int i);
    crw_drain_store s = stores[i];
    crw_drain_entry e;
    foreach (s.words[k]) begin
      crw_drain_word x = s.words[k];
      if (e == null || e.dword != x.addr[31:3]) begin
        e = new();
        e.store   = i;
        e.dword   = x.addr[31:3];
        e.commit  = s.commit;
        e.held_to = s.held_to;
        entries.push_back(e);
      end
      e.words.push_back(x);
    end
  endfunction

  // A word that an older entry of the window, the oldest included, still
  // writes with a fill it needs or holds takes no register. Its store
  // usually merges into that entry at its commit and shares the fill.
  function bit shares(int i, crw_drain_word x);
    for (int j = 0; j < i && j < entries.size(); j++) begin
      crw_drain_entry e = entries[j];
      if (e.empty) continue;
      foreach (e.words[k]) begin
        crw_drain_word y = e.words[k];
        if (y.addr == x.addr && y.write < 0 && (y.mask != 4'hf || y.fill >= 0)) return 1;
      end
    end
    return 0;
  endfunction

  // The head, and a candidate from its C2, can hold a register for a word
  // that needs or holds a fill
  function bit needs_register(int i, crw_drain_word x, longint t);
    if (x.write >= 0 || i > WINDOW) return 0;
    if (i > 0 && t < x.ready) return 0;
    if (x.fill >= 0) return 1;
    return x.mask != 4'hf && !(i >= 1 && shares(i, x));
  endfunction

  // Entry i is one of the two oldest that need or hold a fill at the bank
  function bit owns(int i, int bank, longint t);
    int n = 0;
    foreach (entries[j]) begin
      crw_drain_entry e = entries[j];
      bit             need = 0;
      if (e.empty) continue;
      foreach (e.words[k]) if (e.words[k].bank == bank && needs_register(j, e.words[k], t)) need = 1;
      if (!need) continue;
      if (j == i) return n < REGISTERS;
      n++;
    end
    return 0;
  endfunction

  // An older word at the bank that needs a fill and holds no register
  function bit older_waits(int i, int bank);
    for (int j = 0; j < i && j < entries.size(); j++) begin
      crw_drain_entry e = entries[j];
      foreach (e.words[k]) begin
        crw_drain_word y = e.words[k];
        if (y.bank == bank && y.write < 0 && y.fill < 0 && y.mask != 4'hf && y.held_since < 0) return 1;
      end
    end
    return 0;
  endfunction

  // Another word of the hart at the bank holds a fill
  function bit other_filled(crw_drain_word x);
    foreach (entries[j]) begin
      crw_drain_entry e = entries[j];
      foreach (e.words[k]) begin
        crw_drain_word y = e.words[k];
        if (y != x && y.bank == x.bank && y.write < 0 && y.fill >= 0 && y.held_since >= 0) return 1;
      end
    end
    return 0;
  endfunction

  function void give_up(crw_drain_word x);
    if (x.register >= 0 && holder[x.bank][x.register] == x) holder[x.bank][x.register] = null;
    x.register = -1;
  endfunction

  // A holder keeps its register and a new one takes a free register. The
  // candidate may fill in this cycle only if that register held no fill of
  // another word at the start of the cycle.
  function void take(crw_drain_word x, bit loaded[8][REGISTERS]);
    int free[$];
    for (int r = 0; r < REGISTERS; r++) if (holder[x.bank][r] == null) free.push_back(r);
    if (free.size() == 0) begin
      $error("drain plan: no free fill register at bank %0d", x.bank);
      undecided++;
      return;
    end
    if (free.size() > 1 && loaded[x.bank][free[0]] != loaded[x.bank][free[1]]) begin
      undecided++;
      if (!loaded[x.bank][free[0]]) free.delete(0);
    end
    x.register                 = free[0];
    x.took_loaded              = loaded[x.bank][free[0]];
    holder[x.bank][x.register] = x;
  endfunction

  function void grant_fill(crw_drain_word x, longint t);
    x.fill = t;
    fill_at.push_back(t);
    fill_addr.push_back(x.addr);
  endfunction

  // A store committed in t merges its lower part into the write of the
  // store before it when both lie in one 64-bit word and no word of that
  // write is granted yet. The merged entry stays in place, empty.
  function void merge_at(int i);
    crw_drain_store s = stores[i];
    crw_drain_entry into;
    crw_drain_entry from;
    int             p = -1;
    int             q = -1;
    foreach (entries[j]) if (p < 0 && !entries[j].empty && entries[j].store == i) p = j;
    if (p < 1) return;
    for (int j = p - 1; j >= 0 && q < 0; j--) if (!entries[j].empty) q = j;
    if (q < 0 || entries[q].dword != entries[p].dword || entries[q].written()) return;
    into = entries[q];
    from = entries[p];
    foreach (from.words[k]) begin
      crw_drain_word x    = from.words[k];
      crw_drain_word same = null;
      foreach (into.words[m]) if (into.words[m].addr == x.addr) same = into.words[m];
      if (same == null) into.words.push_back(x);
      else begin
        word_merged++;
        same.mask |= x.mask;

        // The fill and its register go over to the older word, or the
        // needless one is released in the merge cycle.
        if (same.fill < 0 && x.fill >= 0 && x.register >= 0) begin
          give_up(same);
          same.register            = x.register;
          same.held_since          = x.held_since;
          holder[x.bank][x.register] = same;
          x.register               = -1;
        end else give_up(x);
        if (same.fill < 0) same.fill = x.fill;
        foreach (s.words[m]) if (s.words[m] == x) s.words[m] = same;
      end
    end
    if (from.commit > into.commit) into.commit = from.commit;
    if (from.held_to > into.held_to) into.held_to = from.held_to;
    from.words.delete();
    from.empty = 1;
  endfunction

  function void run();
    longint first = CRW_NEVER;
    longint done_at = -1;
    int     accepted = 0;
    foreach (stores[i]) if (stores[i].issue < first) first = stores[i].issue;
    finished          = 0;
    undecided         = 0;
    given_up_to_older = 0;
    older_waiting     = 0;
    oldest_fill_wait  = 0;
    word_shared       = 0;
    word_merged       = 0;
    foreach (holder[b, r]) holder[b][r] = null;
    for (longint t = first; t < first + LIMIT; t++) begin
      crw_drain_entry head;
      crw_drain_entry second;
      bit             oldest[int];
      bit             filling[int];
      bit             loaded[8][REGISTERS];
      crw_drain_word  fresh[$];
      bit             ends = 0;
      int             left;

      oldest.delete();
      filling.delete();
      foreach (stores[i]) if (stores[i].issue == t) begin
        accept(i);
        accepted++;
      end
      if (entries.size() == 0) begin
        if (accepted == stores.size()) begin
          finished = 1;
          break;
        end
        continue;
      end

      // fill registers loaded at the start of the cycle
      foreach (holder[b, r])
        loaded[b][r] = holder[b][r] != null && holder[b][r].fill >= 0 && holder[b][r].write < 0;
      foreach (holder[b, r]) if (holder[b][r] != null && holder[b][r].write >= 0) give_up(holder[b][r]);

      // fill registers taken, and given up with their fills
      fresh.delete();
      foreach (entries[i]) begin
        crw_drain_entry e = entries[i];
        foreach (e.words[k]) begin
          crw_drain_word x = e.words[k];
          if (x.write >= 0) begin
            x.held_since = -1;
            give_up(x);
          end else if (owns(i, x.bank, t) && needs_register(i, x, t)) begin
            if (x.held_since < 0) begin
              x.held_since = t;
              fresh.push_back(x);
            end
          end else begin
            if (x.held_since >= 0 && needs_register(i, x, t)) given_up_to_older++;
            if (i >= 1 && i <= WINDOW && t >= x.ready && x.fill < 0 && x.mask != 4'hf && shares(i, x)) word_shared++;
            x.held_since = -1;
            x.fill       = -1;
            give_up(x);
          end
        end
      end
      foreach (fresh[k]) take(fresh[k], loaded);

      // oldest write
      head = entries[0];
      left = head.left();
      if (head.commit >= 0 && t > head.commit && t > done_at && t > head.held_to)
        foreach (head.words[k]) begin
          crw_drain_word x = head.words[k];
          if (x.write >= 0) continue;
          if (x.fill >= 0 ? t >= x.fill + 2 : x.mask == 4'hf) begin
            x.write = t;
            oldest[x.bank] = 1;
            ends = left == 1;
          end else if (x.fill < 0 && x.held_since >= 0 && !(x.held_since == t && (x.took_loaded || other_filled(x)))) begin
            grant_fill(x, t);
            oldest[x.bank] = 1;
          end else if (x.fill < 0 && x.held_since >= 0) begin
            oldest_fill_wait++;
          end
        end

      // fills ahead, older entries first
      for (int i = 1; i < entries.size() && i <= WINDOW; i++) begin
        crw_drain_entry e = entries[i];
        if (e.empty) continue;
        foreach (e.words[k]) begin
          crw_drain_word x = e.words[k];
          if (x.mask == 4'hf || x.fill >= 0 || x.write >= 0 || x.held_since < 0) continue;
          if (older_waits(i, x.bank)) older_waiting++;
          if (x.held_since == t && x.took_loaded) continue;
          if (oldest.exists(x.bank) || filling.exists(x.bank) || shares(i, x) || older_waits(i, x.bank)) continue;
          grant_fill(x, t);
          filling[x.bank] = 1;
        end
      end

      // the second with the last word of the oldest
      second = (ends && entries.size() > 1) ? entries[1] : null;
      if (second != null && !second.empty && second.commit >= 0 && second.commit < t && t > second.held_to)
        foreach (second.words[k]) begin
          crw_drain_word x = second.words[k];
          if (x.write >= 0 || oldest.exists(x.bank) || filling.exists(x.bank)) continue;
          if (busy.exists(t) && busy[t].exists(x.bank)) continue;
          if (x.mask != 4'hf && !(x.fill >= 0 && x.fill <= t - 2)) continue;
          x.write  = t;
          x.second = 1;
          seconds++;
        end

      // merges at the commits of this cycle
      foreach (stores[i]) if (stores[i].commit == t && stores[i].issue <= t) merge_at(i);

      // completed writes leave with the empty places behind them
      while (entries.size() > 0 && !entries[0].empty && entries[0].left() == 0) begin
        done_at = t;
        void'(entries.pop_front());
        while (entries.size() > 0 && entries[0].empty) void'(entries.pop_front());
      end
    end
  endfunction
endclass
