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

// ---------------------------------------------------------------- fill registers around a late AMO commit
// Hart 0 pushes an AMO A to word WA at bank b and then the stores Y1 and Y2,
// one byte each in two other rows at b. A's word needs a fill before its
// commit, so Y1 and Y2 hold both registers of the hart at b from their C2 but
// do not fill. A is committed late, in c, and holds a register from c + 1,
// so Y2 gives up its unfilled register in c + 1, when A fills. Y1 fills in
// c + 2, the first cycle that A starts with a register. A writes in c + 3
// and answers in c + 5. Y2 takes the register that A frees and fills in
// c + 4, before Y1 is committed.
// Y2's word holds a planted UE, and WA and Y1's word a planted CE. Hart 0
// reads ecccnt in every cycle, so each fill F is counted in F + 3.
class crw_test_frel_refill extends crw_test_window;
  localparam int    ROUNDS = 24;
  localparam string CASE   = "AMO fill in c + 1 with Y1 filled in c + 2 and Y2 in c + 4";

  bit [4:0]  amo_ops[3] = '{CRW_OP_AMOADD, CRW_OP_AMOSWAP, CRW_OP_AMOXOR};
  int        leads[6]   = '{5, 6, 4, 7, 9, 12};

  int        reached;
  longint    fill_at[$];
  bit [31:0] fill_word[$];

  function new(crw_env env);
    super.new(env);
  endfunction

  function void plan_fill(longint cycle, bit [31:0] word);
    fill_at.push_back(cycle);
    fill_word.push_back(word);
  endfunction

  function int fills_by(bit [31:0] word, longint q);
    int n = 0;
    foreach (fill_at[i]) if (fill_word[i] == word && fill_at[i] <= q - 3) n++;
    return n;
  endfunction

  function string plan_text(longint c);
    string text = "";
    foreach (fill_at[i]) text = {text, $sformatf(" 0x%05h in c %s", fill_word[i], offset(fill_at[i] - c))};
    return text;
  endfunction

  // Fill cycles as the counters show them
  function string count_text(crw_csr_trace tr, longint c);
    string     text = "";
    bit [31:0] last = 0;
    for (longint q = tr.first; q < tr.last; q++) begin
      if (!tr.has(q) || tr.value[q] == last) continue;
      if (tr.value[q][31:16] != last[31:16]) text = {text, $sformatf(" UE in c %s", offset(q - 3 - c))};
      if (tr.value[q][15:0] != last[15:0]) text = {text, $sformatf(" CE in c %s", offset(q - 3 - c))};
      last = tr.value[q];
    end
    return text;
  endfunction

  task automatic round(int n, int lead);
    int           bank    = n % 8;
    bit [31:0]    a_word  = window_word(n, bank, 1);
    bit [31:0]    y1_word = window_word(n, bank, 2);
    bit [31:0]    y2_word = window_word(n, bank, 3 + n % 3);
    bit [31:0]    y1_addr = y1_word + n % 4;
    bit [31:0]    y2_addr = y2_word + (n + 1) % 4;
    crw_op        amo     = atomic_op(amo_ops[n % 3], a_word, $urandom());
    crw_op        y1      = st(CRW_OP_SB, y1_addr, model.fresh_value(y1_addr, 1));
    crw_op        y2      = st(CRW_OP_SB, y2_addr, model.fresh_value(y2_addr, 1));
    crw_csr_trace tr      = new();
    bit [38:0]    planted;
    int           bit_a;
    int           bit_b;
    int           wrong   = 0;
    bit           in_plan;
    longint       a1;
    longint       a2;
    longint       c;
    string        what    = $sformatf("round %0d", n);

    settle_words('{a_word, y1_word, y2_word});
    clear_errors(0);
    two_bits(bit_a, bit_b);
    plant(y2_word, bit_a, bit_b, planted);
    plant(y1_word, $urandom_range(0, 38), -1, planted);
    plant(a_word, $urandom_range(0, 38), -1, planted);
    fork
      poll(0, CRW_CSR_ECCCNT, tr);
    join_none
    step_to(crw_log::now + 2);

    amo.commit_early = lead;
    h[0].push(amo);
    h[0].push(y1);
    h[0].push(y2);
    h[0].wait_done(amo);
    drain(0);
    step_to(crw_log::now + 4);
    stop_poll(tr);

    // plan
    a1      = y1.t_issue;
    a2      = y2.t_issue;
    c       = amo.t_commit;
    in_plan = a1 > amo.t_issue && a2 > a1 && c >= a2 + 2 && y1.t_commit > c + 4;
    fill_at.delete();
    fill_word.delete();
    plan_fill(c + 1, a_word);
    plan_fill(c + 2, y1_word);
    plan_fill(c + 4, y2_word);

    expect_true(in_plan, {what, ": round outside its plan"}, 0, a_word,
                "Y1 and Y2 accepted after the AMO, AMO committed in Y2's C2 or later, Y1 committed after c + 4",
                $sformatf("AMO in %0d, Y1 in %0d, Y2 in %0d, commits in %0d and %0d", amo.t_issue, a1, a2, c,
                          y1.t_commit));
    expect_true(tr.first <= a1 && tr.last >= c + 8, {what, ": ecccnt not read over the whole round"}, 0, a_word,
                $sformatf("cycles %0d to %0d", a1, c + 8), $sformatf("cycles %0d to %0d", tr.first, tr.last));
    check_op({what, ": AMO response"}, amo, amo.t_rsp == c + 5, $sformatf("cycle %0d (c + 5)", c + 5),
             $sformatf("cycle %0d (c %s)", amo.t_rsp, offset(amo.t_rsp - c)));

    // fills by the counts
    for (longint q = tr.first; q < tr.last; q++) begin
      int want_ue;
      int want_ce;
      if (!tr.has(q)) continue;
      want_ue = fills_by(y2_word, q);
      want_ce = fills_by(y1_word, q) + fills_by(a_word, q);
      crw_log::checks++;
      if (tr.value[q][31:16] != want_ue || tr.value[q][15:0] != want_ce) begin
        if (wrong++ == 0)
          crw_log::fail({what, ": fill reads counted against the plan"}, 0, amo.tag, amo.name(), amo.addr,
                        $sformatf("UECOUNT %0d, CECOUNT %0d in cycle %0d", want_ue, want_ce, q),
                        $sformatf("UECOUNT %0d, CECOUNT %0d", tr.value[q][31:16], tr.value[q][15:0]));
      end
    end

    if (in_plan && wrong == 0 && amo.t_rsp == c + 5) begin
      reached++;
      count_case(CASE);
    end
    crw_log::note($sformatf("%s: bank %0d, %s committed in c = %0d, Y2 accepted in c %s, plan%s, counted%s", what,
                            bank, amo.name(), c, offset(a2 - c), plan_text(c), count_text(tr, c)));
    repair(y2_word);
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < ROUNDS; n++) round(n, leads[n % 6]);
    crw_log::note($sformatf("rounds with every fill and the AMO response as planned: %0d of %0d", reached, ROUNDS));
    expect_true(reached == ROUNDS, "rounds not run as planned", 0, WINDOW_AREA,
                $sformatf("%0d rounds", ROUNDS), $sformatf("%0d rounds", reached));
    expect_cases('{CASE});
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
