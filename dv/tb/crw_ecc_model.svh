// ============================================================================
// crw_ecc_model.svh : ECC state of the TCM words and the ECC registers
// ============================================================================

// The state of a word is its syndrome, kept as the set of syndromes it may
// have (one bit per value). Writes, backdoor changes, write-backs and
// initializations are events with the window of cycles in which they may
// take effect. A read sees the set its window allows. The events of a word
// are kept in the order of their earliest cycle.

typedef class crw_write;

localparam int CRW_EV_WHOLE = 0;
localparam int CRW_EV_PART  = 1;
localparam int CRW_EV_AMO   = 2;
localparam int CRW_EV_XOR   = 3;
localparam int CRW_EV_SET   = 4;

localparam int CRW_ECC_BLOCK_MAX = 5;
localparam int CRW_ECC_EVENTS_MAX = 256;
localparam int CRW_ECC_FINDS_MAX  = 2000;
localparam int CRW_ECC_MERGES_MAX  = 6;
localparam int CRW_ECC_MERGES_KEPT = 64;

// ---------------------------------------------------------------- merges
// A store that may have been merged at its commit into the write of the
// previous store of its hart. The ports show the merge only through the
// errors it leaves, so while choice is -1 the ECC checks try both ways and
// keep the one that the design's answers allow.
class crw_merge;
  longint   t;
  int       choice = -1;
  bit       trial;
  crw_write into[$];
  crw_write from[$];
  crw_merge up;
  bit       erred;

  function bit on();
    return (choice < 0) ? trial : (choice == 1);
  endfunction
endclass

// ---------------------------------------------------------------- events
class crw_ecc_ev;
  int        id;
  int        what;
  crw_write  rec;
  longint    t_lo;
  longint    t_hi;
  bit        maybe;
  bit [6:0]  syn;
  crw_synset inj = crw_synset'(1);

  // write-back: latest grant of the read and the writes that empty it
  bit        writeback;
  longint    read_hi;
  crw_write  ends[$];
  crw_write  fill_rec;

  // A store merged into an earlier write makes no event of its own, and the
  // write it joined stores a fresh codeword once all four bytes are written.
  function int kind();
    if (rec == null || what > CRW_EV_PART || rec.joiners.size() == 0) return what;
    return (rec.merged_mask() == 4'hf) ? CRW_EV_WHOLE : CRW_EV_PART;
  endfunction

  function crw_synset inj_set();
    if (rec == null) return inj;
    return (rec.joiners.size() == 0) ? rec.inj : rec.merged_inj();
  endfunction

  // A write-back loaded by a fill ends with the write of that fill
  function longint read_end();
    if (fill_rec == null) return read_hi;
    if (fill_rec.gone) return fill_rec.fill_hi;
    if (fill_rec.absorbed()) return fill_rec.tmin;
    return (fill_rec.maybe || fill_rec.tmax >= CRW_NEVER) ? CRW_NEVER : fill_rec.tmax - 2;
  endfunction

  // The write of a fill follows the fill's write-back and replaces the whole
  // word, so a read after that write need not look at the write-back.
  function bit past_fill(longint t);
    return fill_rec != null && !fill_rec.maybe && fill_rec.tmax <= t;
  endfunction

  function bit undecided();
    return (rec != null && rec.merge_open()) || (fill_rec != null && fill_rec.merge_open());
  endfunction

  function longint lo();
    return (rec != null) ? rec.tmin : t_lo;
  endfunction

  function longint hi();
    longint h = t_hi;
    if (rec != null) return rec.maybe ? CRW_NEVER : rec.tmax;
    if (fill_rec != null && !fill_rec.maybe && fill_rec.tmax < CRW_NEVER && fill_rec.tmax - 1 < h) h = fill_rec.tmax - 1;
    foreach (ends[k])
      if (!ends[k].gone && !ends[k].maybe && ends[k].tmax < CRW_NEVER && ends[k].tmax - 1 < h) h = ends[k].tmax - 1;
    return h;
  endfunction

  function bit may_skip();
    return maybe || (rec != null && rec.maybe);
  endfunction

  function bit gone();
    if (fill_rec != null && fill_rec.gone && fill_rec.fill_hi >= CRW_NEVER) return 1;
    if (fill_rec != null && fill_rec.absorbed() && fill_rec.fill_lo >= CRW_NEVER) return 1;
    return rec != null && (rec.gone || rec.absorbed());
  endfunction
endclass

// One read that may have found an error: the window of its grant, the agent
// and word, the syndromes it may have seen and how many reads it made.
class crw_ecc_find;
  longint    lo;
  longint    hi;
  int        agent;
  bit [31:0] word;
  crw_synset syn;
  bit        sure;
  int        nmin = 1;
  int        nmax = 1;
  crw_write  rec;
  int        lead;
  bit        settled;
  bit        loads_wb;

  function longint t_lo();
    return (rec != null) ? rec.fill_from() : lo;
  endfunction

  // A fill made ahead by a store later squashed, cut by reset or merged into
  // an earlier store was granted by the end of its own slot.
  function longint t_hi();
    if (rec != null && rec.gone) return rec.fill_hi;
    if (rec != null && rec.absorbed()) return rec.tmin;
    if (rec != null) return (rec.maybe || rec.tmax >= CRW_NEVER) ? CRW_NEVER : rec.tmax - lead;
    return hi;
  endfunction

  function bit dropped();
    if (rec == null) return 0;
    if (rec.gone) return rec.fill_hi >= CRW_NEVER;
    if (rec.absorbed()) return rec.fill_lo >= CRW_NEVER;
    return t_lo() >= CRW_NEVER;
  endfunction
endclass

class crw_ecc_csrw;
  longint    t;
  int        hart;
  bit [11:0] addr;
  bit [31:0] data;
endclass

// One armed injection of a hart and the writes it may have gone to
class crw_ecc_inj;
  longint    t_arm;
  bit [6:0]  syn;
  crw_write  targets[$];
  bit        sure_target;
  bit        disarmed;
  longint    t_disarm;
endclass

// ---------------------------------------------------------------- model
class crw_ecc_model;
  crw_synset   base[bit [31:0]];
  crw_ecc_ev   evs[bit [31:0]][$];
  bit          filled = 1;
  int          next_id;

  // initializations: start cycle (first row) and the last row written
  longint      init_start[$];
  int          init_last_row[$];
  int          init_done[bit [31:0]];

  // registers
  crw_ecc_csrw csr_log[$];
  crw_ecc_find finds[$];
  crw_ecc_inj  inj[2][$];
  longint      scrub_on[$];
  longint      scrub_off[$];
  longint      epoch;
  longint      reset_t = -1;

  // statistics
  int          queries;
  int          uncertain;
  int          open_sets;
  int          faults_seen;
  int          faults_required;
  int          rec_exact;
  int          rec_loose;
  int          irq_open;
  bit          rec_open;
  bit          finds_dropped;
  int          words_opened;

  // merges not yet decided, and whether the checks are trying them
  crw_merge    merges[$];
  int          merge_words[bit [31:0]];
  bit          trying;
  int          merges_pinned;
  int          merges_given_up;

  // ------------------------------------------------------------- sets
  static function crw_synset one(bit [6:0] s);
    crw_synset r = 0;
    r[s] = 1'b1;
    return r;
  endfunction

  static function bit has_kind(crw_synset set, int k);
    for (int s = 0; s < 128; s++) if (set[s] && crw_ecc_code::kind(7'(s)) == k) return 1;
    return 0;
  endfunction

  static function bit only_kind(crw_synset set, int k);
    if (set == 0) return 0;
    for (int s = 0; s < 128; s++) if (set[s] && crw_ecc_code::kind(7'(s)) != k) return 0;
    return 1;
  endfunction

  static function string set_name(crw_synset set);
    string text = "";
    int    n = 0;
    if (set == '1) return "any syndrome";
    for (int s = 0; s < 128; s++) begin
      if (!set[s]) continue;
      if (n == 6) begin
        text = {text, "|..."};
        break;
      end
      text = {text, (n > 0) ? "|" : "", $sformatf("%02h", s)};
      n++;
    end
    return {"syndrome ", text};
  endfunction

  function crw_synset apply(crw_ecc_ev e, crw_synset set);
    crw_synset r = 0;
    bit        joined = e.rec != null && e.rec.joiners.size() > 0;
    crw_synset inj = joined ? e.inj_set() : ((e.rec != null) ? e.rec.inj : e.inj);
    int        what = joined ? e.kind() : e.what;
    case (what)
      CRW_EV_WHOLE: return inj;
      CRW_EV_SET:   return one(e.syn);
      CRW_EV_XOR: begin
        for (int s = 0; s < 128; s++) if (set[s]) r[7'(s) ^ e.syn] = 1'b1;
        return r;
      end
      default: begin
        for (int s = 0; s < 128; s++) begin
          if (!set[s]) continue;
          if (crw_ecc_code::kind(7'(s)) == CRW_ECC_UE) begin
            if (what == CRW_EV_PART) r[CRW_POISON_SYND] = 1'b1;
            else r[s] = 1'b1;
          end else begin
            r |= inj;
          end
        end
        return r;
      end
    endcase
  endfunction

  // ------------------------------------------------------------- events
  function bit dirty(bit [31:0] word);
    return !filled || base.exists(word) || evs.exists(word) || init_start.size() > 0;
  endfunction

  function crw_synset base_of(bit [31:0] word);
    if (base.exists(word)) return base[word];
    return filled ? crw_synset'(1) : '1;
  endfunction

  // A word with more open events than the model can order is given up:
  // every syndrome becomes possible for it, and the case is counted.
  function void add_event(bit [31:0] word, crw_ecc_ev e);
    int i;
    e.id = next_id++;
    if (!evs.exists(word)) evs[word] = {};
    i = evs[word].size();
    while (i > 0 && evs[word][i-1].lo() > e.lo()) i--;
    evs[word].insert(i, e);
    if (evs[word].size() > 16) fold(word, crw_log::now - 2000);
    if (evs[word].size() > CRW_ECC_EVENTS_MAX) begin
      base[word] = '1;
      evs[word].delete();
      words_opened++;
    end
  endfunction

  // A write-back of a read still pending covers every later read of the
  // same word. That of a fill stands alone, because the fill's write ends it.
  function crw_ecc_ev writeback_open(bit [31:0] word);
    if (!evs.exists(word)) return null;
    for (int i = 0; i < evs[word].size(); i++)
      if (evs[word][i].writeback && evs[word][i].fill_rec == null && evs[word][i].hi() >= CRW_NEVER) return evs[word][i];
    return null;
  endfunction

  // A write granted after the cycle that loads the write-back register
  // empties it, so the write-back comes before that write or never.
  function void add_write(crw_write rec, int what);
    crw_ecc_ev e = new();
    e.what = what;
    e.rec  = rec;
    if (rec.agent < 3 && evs.exists(rec.waddr)) begin
      for (int i = 0; i < evs[rec.waddr].size(); i++) begin
        crw_ecc_ev b = evs[rec.waddr][i];
        if (b.writeback && rec.tmin > b.read_end() && b.ends.size() < 4) b.ends.push_back(rec);
      end
    end
    add_event(rec.waddr, e);
  endfunction

  function void add_fixed(bit [31:0] word, int what, bit [6:0] syn, longint lo, longint hi, bit maybe = 0);
    crw_ecc_ev e = new();
    e.what  = what;
    e.syn   = syn;
    e.t_lo  = lo;
    e.t_hi  = hi;
    e.maybe = maybe;
    add_event(word, e);
  endfunction

  // Events settled long ago go into the base set of the word
  function void fold(bit [31:0] word, longint horizon);
    crw_ecc_ev q[$];
    crw_synset set = base_of(word);
    bit        folded = 0;
    q = evs[word].find(x) with ((!x.gone() || x.undecided()) && !x.past_fill(horizon));
    while (q.size() > 1 && q[0].hi() < horizon && q[1].lo() > q[0].hi() && !q[0].undecided() && !q[1].undecided()) begin
      set = q[0].may_skip() ? set | apply(q[0], set) : apply(q[0], set);
      void'(q.pop_front());
      folded = 1;
    end
    if (folded) base[word] = set;
    evs[word] = q;
  endfunction

  // Every order of the events in one block, each possibly left out when it
  // may come after the read. Entry s of reach holds what the events of the
  // subset s leave in any order. That needs one step per event and subset
  // instead of one per order, and is the same set, because apply() maps
  // each syndrome on its own.
  function crw_synset run_block(crw_ecc_ev blk[$], crw_synset set, longint rmin);
    int        n = blk.size();
    int        must = 0;
    crw_synset reach[];
    crw_synset r = 0;
    if (n == 0) return set;
    reach    = new[1 << n];
    reach[0] = set;
    foreach (blk[i]) if (!(blk[i].hi() >= rmin || blk[i].may_skip())) must |= 1 << i;
    for (int s = 1; s < (1 << n); s++) begin
      reach[s] = 0;
      for (int i = 0; i < n; i++) if (s[i]) reach[s] |= apply(blk[i], reach[s & ~(1 << i)]);
    end
    for (int s = 0; s < (1 << n); s++) if ((s & must) == must) r |= reach[s];
    return r;
  endfunction

  // Syndromes a read granted somewhere in [rmin, rmax] may see, in any way
  // the open merges of the word may have gone
  function crw_synset state(bit [31:0] word, longint rmin, longint rmax, output bit exact);
    crw_merge  q[$];
    crw_synset r = 0;
    bit        e;
    word = {word[31:2], 2'b00};
    if (trying || !merge_words.exists(word)) return state_one(word, rmin, rmax, exact);
    open_merges(word, 0, q);
    if (q.size() == 0) return state_one(word, rmin, rmax, exact);
    exact = 1;
    trying = 1;
    for (int k = 0; k < (1 << q.size()); k++) begin
      set_trial(q, k);
      r |= state_one(word, rmin, rmax, e);
      if (!e) exact = 0;
    end
    trying = 0;
    set_trial(q, 0);
    return r;
  endfunction

  function crw_synset state_one(bit [31:0] word, longint rmin, longint rmax, output bit exact);
    crw_ecc_ev q[$];
    crw_synset set;
    word  = {word[31:2], 2'b00};
    exact = 1;
    queries++;
    materialize(word);
    set = base_of(word);
    if (!evs.exists(word)) return set;
    q = evs[word].find(x) with (!x.gone() && x.lo() <= rmax && !x.past_fill(rmin));
    // Locals of a loop body are cleared by hand, because Verilator keeps
    // them from one pass to the next.
    while (q.size() > 0) begin
      crw_ecc_ev blk[$];
      longint    top;
      blk.delete();
      blk.push_back(q.pop_front());
      top = blk[0].hi();
      while (q.size() > 0 && q[0].lo() <= top) begin
        if (q[0].hi() > top) top = q[0].hi();
        blk.push_back(q.pop_front());
      end
      if (blk.size() == 1 && blk[0].hi() < rmin && !blk[0].may_skip()) begin
        set = apply(blk[0], set);
      end else begin
        crw_synset r;
        bit        ok = 1;
        if (blk.size() > CRW_ECC_BLOCK_MAX) r = run_sweep(blk, set, rmin, ok);
        else r = run_block(blk, set, rmin);
        if (!ok) begin
          exact = 0;
          open_sets++;
          return '1;
        end
        if (r != apply_all(blk, set)) exact = 0;
        set = r;
      end
    end
    if (!exact) uncertain++;
    return set;
  endfunction

  // ------------------------------------------------------------- merge choices
  // Open merges that bear on the word, or on any word when all is set. A
  // merge is decided as separate once a part of the earlier write is known
  // to have been granted by the commit. A merge whose writes are granted and
  // never met a bank error or an injection leaves no trace, so it is set to
  // separate too. Beyond the cap the oldest open merge is taken as separate
  // and counted.
  function void open_merges(bit [31:0] word, bit all, ref crw_merge q[$]);
    q.delete();
    while (merges.size() > CRW_ECC_MERGES_KEPT) begin
      if (merges[0].choice < 0) begin
        merges[0].choice = 0;
        merges_given_up++;
      end
      drop_merge(0);
    end
    for (int i = merges.size() - 1; i >= 0; i--) begin
      crw_merge m = merges[i];
      bit       noted = 0;
      bit       settled = 1;
      bit       here = all;
      if (m.choice < 0) begin
        foreach (m.into[k]) if (!m.into[k].maybe && m.into[k].tmax < m.t) m.choice = 0;
      end
      if (m.choice < 0) begin
        foreach (m.from[k]) begin
          crw_write f = m.from[k];
          if (f.gone) continue;
          if (f.ecc_noted || (f.join_to != null && f.join_to.ecc_noted)) noted = 1;
          if (f.maybe || f.tmax >= CRW_NEVER || f.tmax + 4 >= crw_log::now) settled = 0;
          if (f.join_to != null && f.waddr == word) here = 1;
        end
        if (!noted && settled) m.choice = 0;
        if (noted && settled && !m.erred) begin
          longint lo = CRW_NEVER;
          foreach (m.into[k]) begin
            if (m.into[k].tmin < lo) lo = m.into[k].tmin;
            if (m.into[k].inj != crw_synset'(1)) m.erred = 1;
          end
          foreach (m.from[k]) begin
            bit exact;
            if (m.from[k].inj != crw_synset'(1)) m.erred = 1;
            if (!m.erred && m.from[k].join_to != null && state_one(m.from[k].waddr, lo, crw_log::now, exact) != crw_synset'(1))
              m.erred = 1;
          end
          if (!m.erred) m.choice = 0;
        end
      end
      if (m.choice >= 0) begin
        drop_merge(i);
        continue;
      end
      if (noted && here && q.size() < CRW_ECC_MERGES_MAX) q.push_back(m);
    end
  endfunction

  function void add_merge(crw_merge m);
    merges.push_back(m);
    foreach (m.from[k]) if (m.from[k].join_to != null) merge_words[m.from[k].waddr]++;
  endfunction

  function void drop_merge(int i);
    crw_merge m = merges[i];
    foreach (m.from[k]) begin
      bit [31:0] w = m.from[k].waddr;
      if (m.from[k].join_to == null || !merge_words.exists(w)) continue;
      merge_words[w]--;
      if (merge_words[w] <= 0) merge_words.delete(w);
    end
    merges.delete(i);
  endfunction

  function void set_trial(crw_merge q[$], int k);
    foreach (q[i]) q[i].trial = k[i];
  endfunction

  // Keeps the choices that every passing trial agrees on
  function void pin(crw_merge q[$], bit pass[]);
    foreach (q[i]) begin
      int seen = -1;
      for (int k = 0; k < pass.size(); k++) begin
        if (!pass[k]) continue;
        if (seen < 0) seen = k[i];
        else if (seen != k[i]) seen = 2;
      end
      if (seen == 0 || seen == 1) begin
        q[i].choice = seen;
        merges_pinned++;
      end
    end
  endfunction

  // A read answered with or without a fault for a UE: only the choices under
  // which the words may (fault) or need not (no fault) hold one are kept.
  function void pin_read(bit [31:0] may_words[$], bit [31:0] sure_words[$], longint rmin, longint rmax, bit fault);
    crw_merge q[$];
    crw_merge w_q[$];
    bit       pass[];
    if (merges.size() == 0) return;
    foreach (may_words[i]) begin
      if (!merge_words.exists(may_words[i])) continue;
      open_merges(may_words[i], 0, w_q);
      foreach (w_q[k]) begin
        bit known = 0;
        foreach (q[j]) if (q[j] == w_q[k]) known = 1;
        if (!known) q.push_back(w_q[k]);
      end
    end
    if (q.size() == 0) return;
    if (q.size() > CRW_ECC_MERGES_MAX) q = q[0:CRW_ECC_MERGES_MAX-1];
    pass = new[1 << q.size()];
    trying = 1;
    foreach (pass[k]) begin
      bit exact;
      set_trial(q, k);
      pass[k] = !fault;
      if (fault) foreach (may_words[i]) if (has_kind(state_one(may_words[i], rmin, rmax, exact), CRW_ECC_UE)) pass[k] = 1;
      if (!fault) foreach (sure_words[i]) if (only_kind(state_one(sure_words[i], rmin, rmax, exact), CRW_ECC_UE)) pass[k] = 0;
    end
    trying = 0;
    set_trial(q, 0);
    pin(q, pass);
  endfunction

  // A block too long for run_block(). Only the orders in which no event
  // comes before one whose window ended before its own began are followed.
  // The events handled so far (applied, or left out where they may not
  // happen) are the first p of the block and a mask over the next ones, and
  // each such set is kept once with what its orders leave. A block that
  // needs a wider mask or too many sets is given up (ok = 0).
  function crw_synset run_sweep(crw_ecc_ev blk[$], crw_synset set, longint rmin, output bit ok);
    localparam int WIDTH = 40;
    localparam int STATES_MAX = 256;
    int        n = blk.size();
    longint    lo[];
    longint    hi[];
    bit        skip[];
    bit        tail_ok[];
    crw_synset todo[int][longint];
    crw_synset r = 0;
    crw_synset x;
    longint    key;
    longint    mask;
    longint    minhi;
    int        p;
    int        top;
    int        states = 0;
    bit        final_ok;
    ok = 1;
    lo      = new[n];
    hi      = new[n];
    skip    = new[n];
    tail_ok = new[n + 1];
    foreach (blk[i]) begin
      lo[i]   = blk[i].lo();
      hi[i]   = blk[i].hi();
      skip[i] = blk[i].may_skip();
    end
    tail_ok[n] = 1;
    for (int i = n - 1; i >= 0; i--) tail_ok[i] = tail_ok[i+1] && (hi[i] >= rmin || skip[i]);
    todo[0][0] = set;

    // sets of handled events, fewest first
    for (int c = 0; c <= n; c++) begin
      if (!todo.exists(c)) continue;
      if (todo[c].first(key)) do begin
        p        = int'(key >>> WIDTH);
        mask     = key & ((64'sd1 << WIDTH) - 1);
        x        = todo[c][key];
        top      = p;
        final_ok = 1;
        for (int j = 0; j < WIDTH; j++) if (mask[j]) top = p + j + 1;
        for (int i = p; i < top; i++) if (!mask[i - p] && hi[i] < rmin && !skip[i]) final_ok = 0;
        if (final_ok && tail_ok[top]) r |= x;

        // every event that may come next
        minhi = CRW_NEVER;
        for (int i = p; i < n; i++) begin
          if (i - p < WIDTH && mask[i - p]) continue;
          if (lo[i] > minhi) break;
          if (i - p >= WIDTH || states > STATES_MAX) begin
            ok = 0;
            return '1;
          end
          for (int k = 0; k < 2; k++) begin
            longint    m2;
            int        p2;
            int        c2;
            crw_synset y;
            if (k == 1 && !skip[i]) continue;
            m2 = mask | (64'sd1 << (i - p));
            y  = x;
            if (k == 0) begin
              y = apply(blk[i], x);
              for (int f = p; f < i; f++) if (!mask[f - p] && skip[f] && hi[f] < lo[i]) m2 |= 64'sd1 << (f - p);
            end
            p2 = p;
            while (m2[0]) begin
              m2 = m2 >> 1;
              p2++;
            end
            c2 = p2 + $countones(m2);
            m2 = (longint'(p2) << WIDTH) | m2;
            if (todo.exists(c2) && todo[c2].exists(m2)) begin
              todo[c2][m2] |= y;
            end else begin
              todo[c2][m2] = y;
              states++;
            end
          end
          if (!skip[i] && hi[i] < minhi) minhi = hi[i];
        end
      end while (todo[c].next(key));
      todo.delete(c);
    end
    return r;
  endfunction

  function crw_synset apply_all(crw_ecc_ev blk[$], crw_synset set);
    foreach (blk[i]) set = apply(blk[i], set);
    return set;
  endfunction

  // An initialization writes the zero codeword to row k of every bank in
  // its start cycle plus k. A reset in cycle r lets it write up to r + 1.
  function longint init_row_time(int k, bit [31:0] word, output bit maybe);
    int row = word[16:5];
    maybe = 0;
    if (row > init_last_row[k]) return -1;
    return init_start[k] + row;
  endfunction

  function void materialize(bit [31:0] word);
    int done = init_done.exists(word) ? init_done[word] : 0;
    // a row not yet reached may still be cut by a reset
    for (int k = done; k < init_start.size(); k++) begin
      bit     maybe;
      longint t = init_row_time(k, word, maybe);
      if (t > crw_log::now) break;
      if (t >= 0) add_fixed(word, CRW_EV_SET, 7'h00, t, t, maybe);
      init_done[word] = k + 1;
    end
  endfunction

  // ------------------------------------------------------------- backdoor
  function void on_flip(bit [31:0] word, int index, longint t);
    if (index < 0 || index >= CRW_CW_BITS) return;
    add_fixed({word[31:2], 2'b00}, CRW_EV_XOR, crw_ecc_code::column(index), t, t);
  endfunction

  function void on_set(bit [31:0] word, bit [6:0] syn, longint t);
    add_fixed({word[31:2], 2'b00}, CRW_EV_SET, syn, t, t);
  endfunction

  function void on_powerup(bit [31:0] word, bit [6:0] syn);
    if (syn == 0 && filled) base.delete(word);
    else base[word] = one(syn);
  endfunction

  // ------------------------------------------------------------- errors found
  function crw_ecc_find add_find(int agent, bit [31:0] word, crw_synset syn, longint lo, longint hi,
                                 bit sure, int nmin = 1, int nmax = 1);
    crw_ecc_find f = new();
    f.agent = agent;
    f.word  = {word[31:2], 2'b00};
    f.syn   = syn;
    f.lo    = lo;
    f.hi    = hi;
    f.sure  = sure;
    f.nmin  = nmin;
    f.nmax  = nmax;
    if (syn != crw_synset'(1)) keep_find(f);

    // A corrected word may be written back from the second cycle after the
    // read, when the write-back register was free. A read while one is
    // pending joins it, and only writes after that read still empty it.
    if (has_kind(syn, CRW_ECC_CE)) begin
      crw_ecc_ev e = writeback_open(f.word);
      if (e == null) begin
        e = new();
        e.what      = CRW_EV_SET;
        e.syn       = 7'h00;
        e.t_lo      = lo + 2;
        e.t_hi      = CRW_NEVER;
        e.maybe     = 1;
        e.writeback = 1;
        e.read_hi   = hi;
        add_event(f.word, e);
      end else if (hi > e.read_hi) begin
        e.read_hi = hi;
        for (int k = e.ends.size() - 1; k >= 0; k--) if (e.ends[k].tmin <= hi) e.ends.delete(k);
      end
    end
    return f;
  endfunction

  // A fill read of a partial write, some cycles before the write's grant
  function void add_fill(int agent, crw_write rec, bit ce_known = 0, bit ce = 0);
    crw_ecc_find f = new();
    f.agent = agent;
    f.word  = rec.waddr;
    f.rec   = rec;
    f.lead  = 2;
    f.sure  = 1;
    f.syn   = '1;
    rec.fill_noted = 1;
    keep_find(f);
    if (!ce_known || ce) fill_writeback(f, ce_known);
  endfunction

  // A CE found by a fill loads the write-back register like any other read,
  // and the write of the fill empties it again. A fill still to come is
  // looked at again after every backdoor change of its word.
  function void fill_writeback(crw_ecc_find f, bit ce = 0);
    crw_write  rec = f.rec;
    crw_ecc_ev e;
    bit        exact;
    if (f.loads_wb) return;
    if (!ce && !has_kind(state(rec.waddr, rec.fill_from(), CRW_NEVER, exact), CRW_ECC_CE)) return;
    f.loads_wb  = 1;
    e           = new();
    e.what      = CRW_EV_SET;
    e.syn       = 7'h00;
    e.t_lo      = rec.fill_from() + 2;
    e.t_hi      = CRW_NEVER;
    e.maybe     = 1;
    e.writeback = 1;
    e.fill_rec  = rec;
    e.read_hi   = rec.fill_from();
    add_event(rec.waddr, e);
  endfunction

  function void refill_writebacks(bit [31:0] word, longint t);
    word = {word[31:2], 2'b00};
    for (int i = finds.size() - 1; i >= 0 && i >= finds.size() - 64; i--) begin
      crw_ecc_find f = finds[i];
      if (f.rec == null || f.word != word || f.loads_wb || f.rec.gone) continue;
      if (f.rec.maybe || f.rec.tmax - 2 > t) fill_writeback(f);
    end
  endfunction

  // Beyond the cap the oldest finds go, and the record and the counters are
  // no longer checked exactly until the next reset.
  function void keep_find(crw_ecc_find f);
    finds.push_back(f);
    if (finds.size() > CRW_ECC_FINDS_MAX) begin
      void'(finds.pop_front());
      finds_dropped = 1;
    end
  endfunction

  // A fill made ahead of the commit is optional, so before the commit, after
  // a squash and for a store merged into an earlier one it may not have been
  // made. A partial store made whole by a merge needs no fill when the merge
  // came first.
  function bit fill_maybe(crw_ecc_find f);
    if (f.rec != null && (f.rec.gone || f.rec.absorbed() || f.rec.tmin >= CRW_NEVER)) return 1;
    return f.rec != null && f.rec.joiners.size() > 0 && f.rec.merged_mask() == 4'hf;
  endfunction

  // Syndromes a find saw, worked out once the write it belongs to is settled
  function crw_synset find_syn(crw_ecc_find f);
    bit        exact;
    crw_synset s;
    if (f.rec == null || f.settled) return f.syn;
    s = state(f.word, f.t_lo(), f.t_hi(), exact);
    if (!trying && !f.rec.merge_open() && !f.rec.maybe && f.rec.tmax < CRW_NEVER && f.rec.tmax + 4 < crw_log::now) begin
      f.syn     = s;
      f.settled = 1;
    end
    return s;
  endfunction

  // ------------------------------------------------------------- CSR log
  function bit init_running(longint t);
    foreach (init_start[k]) if (t >= init_start[k] && t <= init_start[k] + init_last_row[k]) return 1;
    return 0;
  endfunction

  function bit scrubbing(longint t);
    foreach (scrub_on[k]) if (t >= scrub_on[k] && t <= scrub_off[k]) return 1;
    return 0;
  endfunction

  function bit scrubbed_ever();
    return scrub_on.size() > 0;
  endfunction

  function bit [31:0] last_write(int hart, bit [11:0] addr, longint t, bit [31:0] dflt, output longint tw);
    bit [31:0] v = dflt;
    tw = -1;
    foreach (csr_log[i]) begin
      if (csr_log[i].t >= t) break;
      if (csr_log[i].addr == addr && (hart < 0 || csr_log[i].hart == hart)) begin
        v  = csr_log[i].data;
        tw = csr_log[i].t;
      end
    end
    return v;
  endfunction

  function bit [2:0] ctl_at(longint t);
    longint tw;
    return last_write(-1, CRW_CSR_ECCCTL, t, 0, tw) & 3'h7;
  endfunction

  function bit [15:0] interval_at(longint t);
    longint tw;
    return last_write(-1, CRW_CSR_ECCSCRUB, t, 32'h3ff, tw) & 16'hffff;
  endfunction

  function longint last_clear(longint t);
    longint c = epoch;
    foreach (csr_log[i]) begin
      if (csr_log[i].t >= t) break;
      if (csr_log[i].addr == CRW_CSR_ECCREC && csr_log[i].data[0]) c = csr_log[i].t;
    end
    return c;
  endfunction

  // Applies a CSR write of one hart in cycle t. Writes of both harts in one
  // cycle are logged hart 0 first.
  function void csr_write(int hart, bit [11:0] addr, bit [31:0] data, longint t);
    crw_ecc_csrw w = new();
    int          at = csr_log.size();
    w.t    = t;
    w.hart = hart;
    w.addr = addr;
    w.data = data;
    while (at > 0 && (csr_log[at-1].t > t || (csr_log[at-1].t == t && csr_log[at-1].hart > hart))) at--;
    csr_log.insert(at, w);

    if (addr == CRW_CSR_ECCCTL) begin
      bit was = scrubbing(t);
      if (data[CRW_ECCCTL_INIT] && !init_running(t) && !init_running(t + 1)) begin
        init_start.push_back(t + 1);
        init_last_row.push_back(CRW_ROWS - 1);
      end
      if (data[CRW_ECCCTL_SCRUB] && !was) begin
        scrub_on.push_back(t + 1);
        scrub_off.push_back(CRW_NEVER);
      end else if (!data[CRW_ECCCTL_SCRUB] && was) begin
        scrub_off[scrub_off.size() - 1] = t;
      end
    end
    if (addr == CRW_CSR_ECCINJ) begin
      if (inj[hart].size() > 0 && !inj[hart][$].disarmed) begin
        inj[hart][$].disarmed = 1;
        inj[hart][$].t_disarm = t;
      end
      if (data[CRW_ECCINJ_ARM]) begin
        crw_ecc_inj n = new();
        bit [38:0]  mask = 0;
        int         a = data[CRW_ECCINJ_A_LO +: 6];
        int         b = data[CRW_ECCINJ_B_LO +: 6];
        if (a < CRW_CW_BITS) mask[a] = 1'b1;
        if (data[CRW_ECCINJ_DOUBLE] && b < CRW_CW_BITS) mask[b] = 1'b1;
        n.t_arm = t;
        n.syn   = crw_ecc_code::mask_syndrome(mask);
        inj[hart].push_back(n);
      end
    end
  endfunction

  // ------------------------------------------------------------- injection
  function crw_ecc_inj armed(int hart);
    if (inj[hart].size() == 0) return null;
    if (inj[hart][$].disarmed || inj[hart][$].sure_target) return null;
    return inj[hart][$];
  endfunction

  // Offers a committed write of the hart, in program order, to an armed
  // injection. Returns the syndromes the write may leave.
  function crw_synset offer(int hart, crw_write rec, bit poison_possible);
    crw_ecc_inj n = armed(hart);
    crw_synset  r = crw_synset'(1);
    if (n == null || rec.maybe) return r;
    if (rec.tmax < CRW_NEVER && rec.tmax <= n.t_arm) return r;
    r[n.syn] = 1'b1;
    n.targets.push_back(rec);
    if (rec.tmin > n.t_arm && !poison_possible && n.targets.size() == 1) begin
      n.sure_target = 1;
      r[0] = 1'b0;
    end
    return r;
  endfunction

  // ARM and DONE as a CSR request in cycle t reads them: 0 no, 1 yes, 2 either
  function void inj_flags(int hart, longint t, output int arm, output int done);
    crw_ecc_inj n;
    longint     first = CRW_NEVER;
    longint     last = -1;
    arm  = 0;
    done = 0;
    for (int i = inj[hart].size() - 1; i >= 0; i--) begin
      if (inj[hart][i].t_arm < t) begin
        n = inj[hart][i];
        break;
      end
    end
    if (n == null) return;
    foreach (n.targets[k]) begin
      crw_write w = n.targets[k];
      if (w.gone) continue;
      if (w.tmin < first) first = w.tmin;
      if (w.maybe || w.tmax >= CRW_NEVER) last = CRW_NEVER;
      else if (w.tmax > last) last = w.tmax;
    end
    if (n.disarmed && n.t_disarm < t) begin
      // a write of eccinj clears DONE, and the arm it replaced may have
      // been applied in the cycle of that write
      arm  = 0;
      done = (first <= n.t_disarm && last >= n.t_disarm) ? 2 : 0;
      if (first == n.t_disarm && last == n.t_disarm && n.sure_target) done = 1;
      return;
    end
    if (first >= t || n.targets.size() == 0) begin
      arm = 1;
      return;
    end
    if (n.sure_target && last < t) begin
      done = 1;
      return;
    end
    arm  = 2;
    done = 2;
  endfunction

  // ------------------------------------------------------------- record
  // Scrub reads made while scrubbing was on, between the last clear and the
  // cycle t, may have found the error of any word that may hold one. With
  // too many such words the record is left open.
  function void scrub_finds(longint t, longint clr, ref crw_ecc_find maybe[$], output bit open);
    bit        words[bit [31:0]];
    open = 0;
    foreach (scrub_on[k]) begin
      longint lo = (scrub_on[k] > clr - 2) ? scrub_on[k] : clr - 2;
      longint hi = (scrub_off[k] < t - 3) ? scrub_off[k] : t - 3;
      if (lo > hi) continue;
      if (!filled || init_start.size() > 0 || base.num() + evs.num() > 1024) begin
        open = 1;
        return;
      end
      if (words.num() == 0) begin
        foreach (base[w]) words[w] = 1;
        foreach (evs[w]) words[w] = 1;
      end
      foreach (words[w]) begin
        bit          exact;
        crw_synset   s = state(w, lo, hi, exact);
        crw_ecc_find f;
        s[0] = 1'b0;
        if (s == 0) continue;
        f = new();
        f.agent = 3;
        f.word  = w;
        f.syn   = s;
        f.lo    = lo;
        f.hi    = hi;
        f.nmin  = 0;
        f.nmax  = 16'hffff;
        maybe.push_back(f);
      end
    end
  endfunction

  // Finds a CSR request in cycle t may see, split into sure and possible,
  // after the last clear
  function void visible(longint t, ref crw_ecc_find sure[$], ref crw_ecc_find maybe[$]);
    longint clr = last_clear(t);
    bit     open;
    scrub_finds(t, clr, maybe, open);
    rec_open = open;
    foreach (finds[i]) begin
      crw_ecc_find f = finds[i];
      crw_synset   s;
      longint      lo = f.t_lo();
      longint      hi = f.t_hi();
      if (f.dropped()) continue;
      if (lo + 3 > t || hi + 2 < clr) continue;
      s = find_syn(f);
      if (only_kind(s, CRW_ECC_CLEAN)) continue;
      if (f.sure && !fill_maybe(f) && !has_kind(s, CRW_ECC_CLEAN) && hi + 3 <= t && lo + 2 >= clr && lo == hi && $countones(s) == 1)
        sure.push_back(f);
      else
        maybe.push_back(f);
    end
  endfunction

  function bit [6:0] first_syn(crw_synset s);
    for (int k = 0; k < 128; k++) if (s[k]) return 7'(k);
    return 0;
  endfunction

  // Record of the sure finds in the order of their cycles
  function bit [31:0] replay(crw_ecc_find sure[$], output bit [31:0] addr);
    bit [31:0] r = 0;
    crw_ecc_find q[$] = sure;
    addr = 0;
    q.sort(x) with (x.lo * 16 + x.word[4:2]);
    while (q.size() > 0) begin
      crw_ecc_find same[$];
      crw_ecc_find take;
      longint      t0 = q[0].lo;
      same.delete();
      take = null;
      while (q.size() > 0 && q[0].lo == t0) same.push_back(q.pop_front());
      foreach (same[k]) if (take == null && crw_ecc_code::kind(first_syn(same[k].syn)) == CRW_ECC_UE) take = same[k];
      if (take == null) take = same[0];
      if (same.size() > 1) r[CRW_ECCREC_OVF] = 1'b1;
      foreach (same[k]) if (same[k].nmin > 1) r[CRW_ECCREC_OVF] = 1'b1;
      if (!r[CRW_ECCREC_VALID] || (!r[CRW_ECCREC_UE] && crw_ecc_code::kind(first_syn(take.syn)) == CRW_ECC_UE)) begin
        if (r[CRW_ECCREC_VALID]) r[CRW_ECCREC_OVF] = 1'b1;
        r[CRW_ECCREC_VALID] = 1'b1;
        r[CRW_ECCREC_UE]    = crw_ecc_code::kind(first_syn(take.syn)) == CRW_ECC_UE;
        r[CRW_ECCREC_AGT_LO +: 2] = 2'(take.agent);
        r[CRW_ECCREC_SYN_LO +: 7] = first_syn(take.syn);
        addr = take.word & 32'h0001_fffc;
      end else begin
        r[CRW_ECCREC_OVF] = 1'b1;
      end
    end
    return r;
  endfunction

  // Checks eccrec or eccaddr as read in cycle t. Exact when every find is
  // sure and timed, else each field against the finds that may be in it.
  function bit check_record(bit is_addr, longint t, bit [31:0] seen, output string expected);
    crw_ecc_find sure[$];
    crw_ecc_find maybe[$];
    bit [31:0]   addr;
    bit [31:0]   r;
    bit          ok;
    int          nmin;
    int          nmax;
    visible(t, sure, maybe);
    r = replay(sure, addr);
    if (rec_open || finds_dropped) begin
      rec_loose++;
      expected = "a record of the right form (scrubbing over words the model does not follow)";
      if (is_addr) return (seen & ~32'h0001_fffc) == 0;
      if (sure.size() > 0 && !seen[CRW_ECCREC_VALID]) return 0;
      return (seen & ~32'h0000_7f1f) == 0 && (seen[CRW_ECCREC_VALID] || seen == 0);
    end
    if (maybe.size() == 0) begin
      rec_exact++;
      expected = $sformatf("0x%08h", is_addr ? addr : r);
      return seen === (is_addr ? addr : r);
    end
    rec_loose++;
    expected = $sformatf("%s consistent with %0d sure and %0d possible errors", is_addr ? "eccaddr" : "eccrec",
                         sure.size(), maybe.size());
    if (!is_addr && sure.size() > 0 && !seen[CRW_ECCREC_VALID]) return 0;
    if (!is_addr && !seen[CRW_ECCREC_VALID]) return seen == 0;
    if (is_addr && seen == 0) return 1;
    nmin = 0;
    nmax = 0;
    foreach (sure[k]) nmin += sure[k].nmin;
    foreach (maybe[k]) nmax += maybe[k].nmax;
    nmax += nmin;
    if (!is_addr && nmin >= 2 && !seen[CRW_ECCREC_OVF]) return 0;
    if (!is_addr && nmax <= 1 && seen[CRW_ECCREC_OVF]) return 0;
    if (!is_addr && r[CRW_ECCREC_UE] && !seen[CRW_ECCREC_UE]) return 0;
    ok = 0;
    sure = {sure, maybe};
    foreach (sure[k]) begin
      crw_ecc_find f = sure[k];
      crw_synset   s = find_syn(f);
      if (is_addr) begin
        if (seen === (f.word & 32'h0001_fffc)) ok = 1;
      end else if (seen[CRW_ECCREC_AGT_LO +: 2] == f.agent && s[seen[CRW_ECCREC_SYN_LO +: 7]]
                   && (crw_ecc_code::kind(seen[CRW_ECCREC_SYN_LO +: 7]) == CRW_ECC_UE) == seen[CRW_ECCREC_UE]) begin
        ok = 1;
      end
    end
    if (!is_addr && (seen & ~32'h0000_7f1f) != 0) ok = 0;
    return ok;
  endfunction

  // Counts of one kind in [low, high] since the last write of ecccnt
  function void counts(longint t, int k, output int low, output int high);
    crw_ecc_find sure[$];
    crw_ecc_find maybe[$];
    longint      tw;
    bit [31:0]   v = last_write(-1, CRW_CSR_ECCCNT, t, 0, tw);
    longint      from = (tw >= 0) ? tw : epoch;
    low  = (k == CRW_ECC_CE) ? v[15:0] : v[31:16];
    high = low;
    foreach (finds[i]) begin
      crw_ecc_find f = finds[i];
      crw_synset   s;
      longint      lo = f.t_lo();
      longint      hi = f.t_hi();
      if (f.dropped()) continue;
      if (lo + 3 > t || hi + 2 < from) continue;
      s = find_syn(f);
      if (!has_kind(s, k)) continue;
      if (f.sure && !fill_maybe(f) && only_kind(s, k) && hi + 3 <= t && lo + 2 >= from) low += f.nmin;
      high += f.nmax;
    end
    if (scrubbed_ever() || finds_dropped) high = 32'hffff;
    if (finds_dropped) low = 0;
    if (low > 32'hffff) low = 32'hffff;
    if (high > 32'hffff) high = 32'hffff;
  endfunction

  // ------------------------------------------------------------- CSR reads
  // Checks the value a CSR request of the hart in cycle t returned. The
  // record and the counters are tried under each way the open merges may
  // have gone, and the ways they rule out are dropped.
  function bit csr_check(int hart, bit [11:0] addr, longint t, bit [31:0] seen, output string expected);
    crw_merge q[$];
    bit       pass[];
    bit       any = 0;
    string    first;
    if (!(addr inside {CRW_CSR_ECCREC, CRW_CSR_ECCADDR, CRW_CSR_ECCCNT}) || merges.size() == 0)
      return csr_check_one(hart, addr, t, seen, expected);
    open_merges(0, 1, q);
    if (q.size() == 0) return csr_check_one(hart, addr, t, seen, expected);
    pass   = new[1 << q.size()];
    trying = 1;
    foreach (pass[k]) begin
      string e;
      set_trial(q, k);
      pass[k] = csr_check_one(hart, addr, t, seen, e);
      if (k == 0) first = e;
      if (pass[k]) any = 1;
    end
    trying = 0;
    set_trial(q, 0);
    expected = first;
    if (any) pin(q, pass);
    return any;
  endfunction

  function bit csr_check_one(int hart, bit [11:0] addr, longint t, bit [31:0] seen, output string expected);
    longint tw;
    case (addr)
      CRW_CSR_ECCCTL: begin
        bit [31:0] e = {init_running(t), 28'd0, ctl_at(t)};
        expected = $sformatf("0x%08h", e);
        return seen === e;
      end
      CRW_CSR_ECCSCRUB: begin
        bit [15:0] iv = interval_at(t);
        int        most = passes_max(t);
        expected = $sformatf("interval 0x%04h, passes 0 to %0d", iv, most);
        return seen[15:0] === iv && seen[31:16] <= most;
      end
      CRW_CSR_ECCREC:  return check_record(0, t, seen, expected);
      CRW_CSR_ECCADDR: return check_record(1, t, seen, expected);
      CRW_CSR_ECCCNT: begin
        int ce_lo;
        int ce_hi;
        int ue_lo;
        int ue_hi;
        counts(t, CRW_ECC_CE, ce_lo, ce_hi);
        counts(t, CRW_ECC_UE, ue_lo, ue_hi);
        expected = $sformatf("CE %0d to %0d, UE %0d to %0d", ce_lo, ce_hi, ue_lo, ue_hi);
        return seen[15:0] >= ce_lo && seen[15:0] <= ce_hi && seen[31:16] >= ue_lo && seen[31:16] <= ue_hi;
      end
      CRW_CSR_ECCINJ: begin
        bit [31:0] v = last_write(hart, CRW_CSR_ECCINJ, t, 0, tw) & 32'h0001_3f3f;
        int        arm;
        int        done;
        inj_flags(hart, t, arm, done);
        expected = $sformatf("0x%08h with ARM %s and DONE %s", v, arm == 2 ? "either" : (arm ? "1" : "0"),
                             done == 2 ? "either" : (done ? "1" : "0"));
        if ((seen & 32'h0001_3f3f) !== v || (seen & ~32'hc001_3f3f) != 0) return 0;
        if (arm != 2 && seen[CRW_ECCINJ_ARM] != arm) return 0;
        if (done != 2 && seen[CRW_ECCINJ_DONE] != done) return 0;
        return 1;
      end
      default: begin
        expected = "error";
        return 0;
      end
    endcase
  endfunction

  function int passes_max(longint t);
    longint reads = 0;
    foreach (scrub_on[k]) begin
      longint stop = (scrub_off[k] < t) ? scrub_off[k] : t;
      if (stop > scrub_on[k]) reads += (stop - scrub_on[k]) / (interval_at(scrub_on[k]) + 1) + 1;
    end
    return (reads / CRW_ROWS > 16'hffff) ? 16'hffff : int'(reads / CRW_ROWS);
  endfunction

  // ------------------------------------------------------------- interrupt
  // Level of ecc_irq in cycle t: 0, 1, or 2 when the model cannot tell
  function int irq_expect(longint t);
    crw_merge q[$];
    int       level;
    if (merges.size() == 0) return irq_expect_one(t);
    open_merges(0, 1, q);
    if (q.size() == 0) return irq_expect_one(t);
    trying = 1;
    for (int k = 0; k < (1 << q.size()); k++) begin
      int v;
      set_trial(q, k);
      v = irq_expect_one(t);
      if (k == 0) level = v;
      else if (v != level) level = 2;
    end
    trying = 0;
    set_trial(q, 0);
    return level;
  endfunction

  function int irq_expect_one(longint t);
    crw_ecc_find sure[$];
    crw_ecc_find maybe[$];
    bit [31:0]   addr;
    bit [31:0]   r;
    bit [2:0]    ctl = ctl_at(t - 1);
    if (reset_t >= 0 && t <= reset_t + 8) return 2;
    if (finds.size() == 0 && !scrubbed_ever()) return 0;
    if (ctl[CRW_ECCCTL_CEIE] == 0 && ctl[CRW_ECCCTL_UEIE] == 0) return 0;

    // many errors since the last clear: the record is followed by the CSR
    // checks only, which keeps the cost per cycle low
    if (finds_dropped || finds.size() > 256) begin
      irq_open++;
      return 2;
    end
    visible(t - 1, sure, maybe);
    r = replay(sure, addr);
    if (maybe.size() != 0 || rec_open || finds_dropped) begin
      irq_open++;
      return 2;
    end
    if (!r[CRW_ECCREC_VALID]) return 0;
    return r[CRW_ECCREC_UE] ? ctl[CRW_ECCCTL_UEIE] : ctl[CRW_ECCCTL_CEIE];
  endfunction

  // ------------------------------------------------------------- reset
  // The ECC registers, the record and the counters return to their reset
  // values. An initialization cut by the reset in cycle t has written its
  // rows up to cycle t + 1.
  function void on_reset(longint t);
    foreach (init_start[k]) begin
      if (t + 1 >= init_start[k] && t + 1 < init_start[k] + init_last_row[k])
        init_last_row[k] = int'(t + 1 - init_start[k]);
      else if (t + 1 < init_start[k])
        init_last_row[k] = -1;
    end
    foreach (scrub_off[k]) if (scrub_off[k] > t) scrub_off[k] = t + 1;
    csr_log.delete();
    finds.delete();
    finds_dropped = 0;
    inj[0].delete();
    inj[1].delete();
    foreach (merges[i]) if (merges[i].choice < 0) merges[i].choice = 0;
    merges.delete();
    merge_words.delete();
    epoch   = t;
    reset_t = t;
  endfunction
endclass
