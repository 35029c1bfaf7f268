// ============================================================================
// crw_tests_window.svh : fill release, pair and LR window tests
// ============================================================================

// ---------------------------------------------------------------- shared steps
class crw_test_window extends crw_test_closure;
  localparam bit [31:0] WINDOW_AREA = 32'h0001_4000;
  localparam int        RUN_OUT     = 62;
  localparam int        SC_GAP      = 20;

  bit     watching;
  longint written_at[bit [31:0]];

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] window_word(int n, int bank, int row = 0);
    return WINDOW_AREA + 32'h200 * n + 32 * row + 4 * bank;
  endfunction

  function void setup_harts();
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
  endfunction

  // Grant cycle of the write that first leaves each word holding its new
  // value, read from the RAM at every edge
  task automatic watch_words(bit [31:0] words[$], bit [31:0] values[$]);
    written_at.delete();
    while (watching) begin
      @(h[0].vif.cb);
      #0.5;
      foreach (words[i])
        if (!written_at.exists(words[i]) && crw_ecc_code::correct(cw_read(words[i])) == values[i])
          written_at[words[i]] = crw_log::now;
    end
  endtask

  task automatic stop_watch();
    step_to(crw_log::now + 1);
    watching = 0;
    step_to(crw_log::now + 1);
  endtask

  function longint seen_at(bit [31:0] word);
    return written_at.exists(word) ? written_at[word] : CRW_NEVER;
  endfunction

  task automatic settle_words(bit [31:0] words[$]);
    foreach (words[i]) begin
      known[words[i]] = model.fresh_value(words[i], 4);
      h[0].push(mk(CRW_OP_SW, words[i], known[words[i]]));
    end
    drain(0);
  endtask
endclass

// ---------------------------------------------------------------- fill register taken again after a merge
// Hart 1's LR guard holds hart 0's oldest store Q, so the stores behind it
// stay in the fill-ahead window. P and S write bytes of one word W at bank
// b and Z a byte of another row there. P fills first. Once P's fill is
// granted, S asks for a register and fills its own copy of W, so the two
// fill registers of the hart at b are held by P and S and Z waits. S is
// committed late and merges into P, whose fill makes S's fill needless, so
// S gives its register up in its commit cycle t and Z takes it. Z cannot
// fill in t, because the register still holds S's fill, and fills in t + 1
// at the otherwise idle bank.
// W holds a planted UE and Z's word a planted CE, and hart 0 reads ecccnt
// in every cycle, so each fill F is counted in F + 3. The fill cycles come
// from the drain plan of the reference model. S is pushed with P in half
// the rounds and after P's fill in the others.
class crw_test_frel_refill extends crw_test_window;
  localparam int ROUNDS   = 16;
  localparam int SC_AT    = 40;
  localparam int MIN_HITS = 4;

  int hits;
  int planned;

  function new(crw_env env);
    super.new(env);
  endfunction

  // Fills of one word counted by cycle q, by the plan
  function int fills_by(crw_drain_plan plan, bit [31:0] word, longint q);
    int n = 0;
    foreach (plan.fill_at[i]) if (plan.fill_addr[i] == word && plan.fill_at[i] <= q - 3) n++;
    return n;
  endfunction

  task automatic round(int n, int gap, int delay);
    int            bank   = n % 8;
    bit [31:0]     w      = window_word(n, bank, 1);
    bit [31:0]     z      = window_word(n, bank, 2 + n % 3);
    bit [31:0]     q_word = window_word(n, bank ^ 4, 5);
    crw_op         lr     = atomic_op(CRW_OP_LR, q_word ^ 32'h4);
    crw_op         sc;
    crw_op         q      = st(CRW_OP_SW, q_word, model.fresh_value(q_word, 4));
    crw_op         p      = st(CRW_OP_SB, w, model.fresh_value(w, 1));
    crw_op         s      = st(CRW_OP_SB, w + 1 + n % 3, model.fresh_value(w + 1 + n % 3, 1));
    crw_op         zs     = st(CRW_OP_SB, z + 3, model.fresh_value(z + 3, 1));
    crw_csr_trace  tr     = new();
    crw_drain_plan plan   = new();
    crw_drain_word ws;
    crw_drain_word wz;
    bit [38:0]     planted;
    int            bit_a;
    int            bit_b;
    int            wrong = 0;
    longint        t;
    string         what   = $sformatf("round %0d", n);

    settle_words('{w, z, q_word, q_word ^ 32'h4});
    clear_errors(0);
    two_bits(bit_a, bit_b);
    plant(w, bit_a, bit_b, planted);
    plant(z, $urandom_range(0, 38), -1, planted);
    h[1].exec(lr);
    fork
      poll(0, CRW_CSR_ECCCNT, tr);
    join_none
    step_to(crw_log::now + 2);

    s.commit_delay = delay;
    h[0].push(q);
    h[0].push(p);
    if (gap > 0) step_to(crw_log::now + gap);
    h[0].push(s);
    h[0].push(zs);
    while (!s.committed) step_to(crw_log::now + 1);
    t = s.t_commit;
    step_to((lr.t_rsp + SC_AT > t + 8) ? lr.t_rsp + SC_AT : t + 8);
    sc = atomic_op(CRW_OP_SC, q_word ^ 32'h4, model.fresh_value(q_word ^ 32'h4, 4));
    h[1].exec(sc);
    drain(0);
    step_to(crw_log::now + 4);
    stop_poll(tr);

    void'(plan.add(q.addr, 4, q.t_issue, q.t_commit, sc.t_rsp - 2));
    void'(plan.add(p.addr, 1, p.t_issue, p.t_commit));
    void'(plan.add(s.addr, 1, s.t_issue, s.t_commit));
    void'(plan.add(zs.addr, 1, zs.t_issue, zs.t_commit));
    plan.run();
    ws = plan.word(2, w);
    wz = plan.word(3, z);

    check_value({what, ": SC of hart 1 with hart 0's oldest store held"}, 1, sc, 0, sc.rdata);
    expect_true(plan.finished && plan.undecided == 0, {what, ": drain plan not exact"}, 0, w, "one plan",
                $sformatf("finished %0d, %0d open register choices", plan.finished, plan.undecided));
    expect_true(t < sc.t_rsp - 2, {what, ": S committed after the guard ended"}, 0, s.addr,
                $sformatf("before cycle %0d", sc.t_rsp - 2), $sformatf("cycle %0d", t));

    // fills by the counts, UEs of W and CEs of Z's word
    for (longint c = tr.first; c < tr.last; c++) begin
      int want_ue;
      int want_ce;
      if (!tr.has(c)) continue;
      want_ue = fills_by(plan, w, c);
      want_ce = fills_by(plan, z, c);
      crw_log::checks++;
      if (tr.value[c][31:16] != want_ue || tr.value[c][15:0] != want_ce) begin
        if (wrong++ == 0)
          crw_log::fail({what, ": fill reads counted against the drain plan"}, 0, s.tag, s.name(), s.addr,
                        $sformatf("UECOUNT %0d, CECOUNT %0d in cycle %0d", want_ue, want_ce, c),
                        $sformatf("UECOUNT %0d, CECOUNT %0d", tr.value[c][31:16], tr.value[c][15:0]));
      end
    end

    if (ws.fill >= 0 && ws.fill < t && wz.fill == t + 1) begin
      planned++;
      if (wrong == 0) begin
        hits++;
        count_case("fill of Z in the cycle after S's merge released S's register");
      end
    end
    crw_log::note($sformatf("%s: bank %0d, S pushed %0d cycles after P, committed in t = %0d, plan fills%s, %s", what,
                            bank, gap, t, fill_list(plan, t), (wrong == 0) ? "counts as planned" : "counts differ"));
    repair(w);
  endtask

  function string fill_list(crw_drain_plan plan, longint t);
    string text = "";
    foreach (plan.fill_at[i]) text = {text, $sformatf(" 0x%05h in t %s", plan.fill_addr[i], offset(plan.fill_at[i] - t))};
    return text;
  endfunction

  virtual task body();
    setup_harts();
    for (int n = 0; n < ROUNDS; n++) round(n, (n % 2) ? 6 : 0, 3 + 2 * ((n / 2) % 4));
    crw_log::note($sformatf("release and refill planned in %0d rounds, seen at the counters in %0d", planned, hits));
    expect_true(hits >= MIN_HITS, "too few fills in the cycle after a merge released their register", 0, WINDOW_AREA,
                $sformatf("%0d or more", MIN_HITS), $sformatf("%0d", hits));
    expect_cases('{"fill of Z in the cycle after S's merge released S's register"});
  endtask
endclass

// ---------------------------------------------------------------- pair write in the cycle of an LR
// Hart 0's LR guard on granule H holds hart 1's store S1 until it runs out
// in E = L + 62. Hart 1's next store S2 writes one word of granule G at an
// idle bank, so when S1 is offered in E + 1 at its own idle bank, S2 is
// written with it as the second of a pair. Hart 0's LR to the other word of
// G is placed to be granted around E + 1. A write in the cycle of the LR is
// ordered before it and leaves the reservation valid, and a later write of
// S2 is held by the LR's guard until the SC, so the SC succeeds in every
// round. The write cycles are read from the RAM, and S2's is also seen
// through hart 1's FENCE W, accepted in the cycle after it.
class crw_test_pair_with_lr extends crw_test_window;
  localparam int ROUNDS      = 24;
  localparam int STORE_BOUND = 6;
  localparam int MIN_HITS    = 4;

  int hits;
  int earlier;
  int later;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, int shift);
    int        pair_bank = 2 * (n % 4) + (n / 4) % 2;
    int        held_bank = (pair_bank + 4) % 8;
    bit [31:0] pair_word = window_word(n, pair_bank);
    bit [31:0] lr_word   = pair_word ^ 32'h4;
    bit [31:0] held_word = window_word(n, held_bank, 3);
    crw_op     guard_lr  = atomic_op(CRW_OP_LR, held_word ^ 32'h4);
    crw_op     lr        = atomic_op(CRW_OP_LR, lr_word);
    crw_op     sc;
    crw_op     s1        = st(CRW_OP_SW, held_word, model.fresh_value(held_word, 4));
    crw_op     s2        = st(CRW_OP_SW, pair_word, model.fresh_value(pair_word, 4));
    crw_op     fe        = fence(4'b0001, 4'b0001);
    longint    e;
    longint    g;
    longint    w1;
    longint    w2;

    settle_words('{pair_word, lr_word, held_word, held_word ^ 32'h4});
    h[0].exec(guard_lr);
    e = guard_lr.t_rsp + RUN_OUT;
    h[1].push(s1);
    h[1].push(s2);
    h[1].push(fe);
    watching = 1;
    fork
      watch_words('{held_word, pair_word}, '{s1.sdata, s2.sdata});
    join_none

    // an LR pushed at edge x is granted in x + 3
    step_to(e - 2 + shift);
    h[0].push(lr);
    h[0].wait_done(lr);
    step_to(lr.t_rsp + SC_GAP);
    sc = atomic_op(CRW_OP_SC, lr_word, model.fresh_value(lr_word, 4));
    h[0].exec(sc);
    h[1].wait_done(fe);
    quiet_all();
    stop_watch();

    g  = lr.t_rsp - 2;
    w1 = seen_at(held_word);
    w2 = seen_at(pair_word);
    check_op("store held by the guard written before the guard ran out", s1, w1 > e,
             $sformatf("after cycle %0d", e), (w1 == CRW_NEVER) ? "never" : $sformatf("cycle %0d", w1));
    check_op("store held by the guard written late after the guard ran out", s1, w1 <= e + STORE_BOUND,
             $sformatf("by cycle %0d (E + %0d)", e + STORE_BOUND, STORE_BOUND),
             (w1 == CRW_NEVER) ? "never" : $sformatf("cycle %0d", w1));
    check_op("FENCE W of hart 1 not accepted in the cycle after its last store was written", fe, fe.t_issue == w2 + 1,
             $sformatf("cycle %0d", w2 + 1), $sformatf("cycle %0d", fe.t_issue));
    if (w2 > g)
      check_op("store to the LR's granule written inside the LR's guard", s2, w2 > sc.t_rsp - 2,
               $sformatf("after cycle %0d", sc.t_rsp - 2), $sformatf("cycle %0d", w2));
    check_value($sformatf("SC after a store to the other word written in the LR cycle %s", offset(w2 - g)), 0, sc, 0,
                sc.rdata);

    if (w2 == g && w1 == g) begin
      hits++;
      count_case("second of a pair written in the cycle of the LR");
    end else if (w2 <= g) earlier++;
    else later++;
    crw_log::note($sformatf("round %0d: LR granted in E %s, S1 written in E %s, S2 in E %s, SC answered %0d",
                            n, offset(g - e), offset(w1 - e), offset(w2 - e), sc.rdata));

    known[pair_word] = s2.sdata;
    known[held_word] = s1.sdata;
    if (sc.rdata == 0) known[lr_word] = sc.sdata;
    check_word_everywhere("word of the LR and SC read back", lr_word, known[lr_word]);
    check_word_everywhere("word of the second read back", pair_word, known[pair_word]);
  endtask

  virtual task body();
    int shifts[4] = '{0, -1, 0, 1};
    setup_harts();
    for (int n = 0; n < ROUNDS; n++) round(n, shifts[n % 4]);
    crw_log::note($sformatf("second written in the LR's cycle in %0d rounds, before it in %0d, after it in %0d",
                            hits, earlier, later));
    expect_true(hits >= MIN_HITS, "too few seconds written in the cycle of the LR", 0, WINDOW_AREA,
                $sformatf("%0d or more", MIN_HITS), $sformatf("%0d", hits));
    expect_cases('{"second of a pair written in the cycle of the LR"});
  endtask
endclass

// ---------------------------------------------------------------- LR between a guard's end and its held write
// Hart 0's LR guards granule G and holds a write W of another agent to G:
// a DMA beat with whole words or with a partial word, or a store of hart 1
// with whole words or with a partial word. The guard ends in E, when it runs
// out (E = L + 62) or when a store of hart 0 to another granule is granted,
// seen in the RAM. Hart 0's next LR to G is granted in g, from E + 1 on.
// W counts as waiting until its last word is granted in w, so an LR with
// E < g < w arms no guard and W is granted by the bound of the "held write
// after the guard" table. W then clears the reservation and the SC fails.
// With w <= g, W is ordered before the LR and the SC succeeds. A DMA read
// of both words of G before W makes hart 0 the first in the round-robin
// order at both banks in most rounds, so the LR wins a bank that W needs in
// E + 1. The model decides the SC where it can, and the rule above is
// checked in every round.
class crw_test_guard_held_lr extends crw_test_window;
  localparam int ROUNDS   = 48;
  localparam int MIN_HITS = 8;

  int    bound[4]     = '{3, 7, 6, 13};
  string kind_name[4] = '{"DMA beat, whole words", "DMA beat, partial word", "store of hart 1, whole words",
                          "store of hart 1, partial word"};
  int    in_window[4];
  int    out_window[4];
  int    decided;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, int kind, int lead, bit same_word, bit by_store, bit prime);
    int           bank    = 2 * (n % 4) + (n / 4) % 2;
    int           x_bank  = (bank + 4) % 8;
    bit [31:0]    lr_word = window_word(n, bank);
    bit [31:0]    w_word  = same_word ? lr_word : lr_word ^ 32'h4;
    bit [31:0]    x_word  = window_word(n, x_bank, 4);
    bit [31:0]    other   = window_word(n, bank, 6);
    crw_op        lr1     = atomic_op(CRW_OP_LR, lr_word);
    crw_op        lr2     = atomic_op(CRW_OP_LR, lr_word);
    crw_op        sc;
    crw_op        x_store = st(CRW_OP_SW, x_word, model.fresh_value(x_word, 4));
    crw_op        held;
    crw_op        fe      = fence(4'b0001, 4'b0001);
    crw_axi_burst beat;
    bit [63:0]    beat_data;
    logic [31:0]  read_value;
    bit           read_ok;
    longint       e;
    longint       g;
    longint       w;
    longint       done_at;
    int           exact_before;
    bit           expect_fail;

    settle_words('{lr_word, lr_word ^ 32'h4, x_word});
    h[0].exec(lr1);
    if (prime) dma_read_word(other, read_value, read_ok);

    case (kind)
      0: begin
        dma.write_word(w_word, model.fresh_value(w_word, 4));
        beat = dma.master.last_burst;
      end
      1: dma_beat(w_word, 8'b0000_0110 << (4 * w_word[2]), beat, beat_data);
      2: held = st(CRW_OP_SW, w_word, model.fresh_value(w_word, 4));
      default: held = st(CRW_OP_SH, w_word + 2 * (n % 2), model.fresh_value(w_word + 2 * (n % 2), 2));
    endcase
    if (kind >= 2) begin
      h[1].push(held);
      h[1].push(fe);
    end

    if (by_store) begin
      watching = 1;
      fork
        watch_words('{x_word}, '{x_store.sdata});
      join_none
      step_to(lr1.t_rsp + 30);
      h[0].push(x_store);
      h[0].push(lr2);
      h[0].wait_done(lr2);
      stop_watch();
      e = seen_at(x_word);
    end else begin
      // an LR pushed at edge x is granted in x + 3
      e = lr1.t_rsp + RUN_OUT;
      step_to(e - 3 + lead);
      h[0].push(lr2);
      h[0].wait_done(lr2);
    end

    step_to(lr2.t_rsp + SC_GAP);
    sc = atomic_op(CRW_OP_SC, lr_word, model.fresh_value(lr_word, 4));
    exact_before = model.sc_exact;
    h[0].exec(sc);
    if (model.sc_exact > exact_before) decided++;
    if (kind < 2) begin
      wait_burst_edge(beat, done_at);
      w = done_at - 1;
    end else begin
      h[1].wait_done(fe);
      w = fe.t_issue - 1;
    end
    quiet_all();

    g           = lr2.t_rsp - 2;
    expect_fail = g < w;
    check_op("guard end not seen", lr2, e != CRW_NEVER && e < g, "E before the grant of the next LR",
             (e == CRW_NEVER) ? "no write of the guard's own store" : $sformatf("E = %0d, LR in %0d", e, g));
    check_op($sformatf("%s granted before the guard ended", kind_name[kind]), lr2, w > e,
             $sformatf("after cycle %0d", e), $sformatf("cycle %0d", w));
    check_op($sformatf("%s granted late after the guard ended", kind_name[kind]), lr2, w <= e + bound[kind],
             $sformatf("by cycle %0d (E + %0d)", e + bound[kind], bound[kind]),
             $sformatf("cycle %0d (E + %0d)", w, w - e));
    check_value($sformatf("SC of an LR granted in E %s with the held write granted in E %s", offset(g - e),
                          offset(w - e)), 0, sc, expect_fail ? 1 : 0, sc.rdata);

    if (expect_fail) begin
      in_window[kind]++;
      count_case({"LR between the guard end and the held write: ", kind_name[kind]});
      if (by_store) count_case("LR between the guard end and the held write, guard ended by a store");
    end else out_window[kind]++;
    crw_log::note($sformatf("round %0d: %s, guard %s in E, LR granted in E %s, held write in E %s, SC answered %0d",
                            n, kind_name[kind], by_store ? "ended by a store" : "ran out", offset(g - e), offset(w - e),
                            sc.rdata));

    h[0].push(fence(4'b0001, 4'b0001));
    quiet_all();
    env.axi.wait_idle();
    known.delete(lr_word);
    known.delete(lr_word ^ 32'h4);
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < ROUNDS; n++) begin
      int  kind      = n % 4;
      int  lead      = 1 + (n / 4) % 3;
      bit  same_word = (kind % 2 == 0) || (n / 12) % 2;
      bit  by_store  = (n / 24) % 2 && lead == 1;
      bit  prime     = n % 7 != 3;
      round(n, kind, lead, same_word, by_store, prime);
    end
    for (int k = 0; k < 4; k++)
      crw_log::note($sformatf("%s: LR inside the window in %0d rounds, outside in %0d", kind_name[k], in_window[k],
                              out_window[k]));
    crw_log::note($sformatf("reference model decided %0d of %0d SCs", decided, ROUNDS));
    expect_true(in_window[0] + in_window[1] + in_window[2] + in_window[3] >= MIN_HITS, "too few LRs inside the window", 0,
                WINDOW_AREA, $sformatf("%0d or more", MIN_HITS),
                $sformatf("%0d", in_window[0] + in_window[1] + in_window[2] + in_window[3]));
    expect_cases('{{"LR between the guard end and the held write: ", kind_name[0]},
                   {"LR between the guard end and the held write: ", kind_name[1]},
                   {"LR between the guard end and the held write: ", kind_name[2]},
                   {"LR between the guard end and the held write: ", kind_name[3]},
                   "LR between the guard end and the held write, guard ended by a store"});
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_window(string name, crw_env env);
  case (name)
    "frel_refill":   begin crw_test_frel_refill t = new(env);   return t; end
    "pair_with_lr":  begin crw_test_pair_with_lr t = new(env);  return t; end
    "guard_held_lr": begin crw_test_guard_held_lr t = new(env); return t; end
    default: return null;
  endcase
endfunction
