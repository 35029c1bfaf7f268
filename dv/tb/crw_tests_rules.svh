// ============================================================================
// crw_tests_rules.svh : LR/SC, barrier and bank arbitration rules
// ============================================================================

// ---------------------------------------------------------------- shared steps
class crw_test_rules extends crw_test_gaps;
  localparam bit [31:0] AREA = 32'h0001_0000;

  bit [31:0] known[bit [31:0]];

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 40000;
  endfunction

  function string offset(longint cycles);
    return $sformatf("%s %0d", (cycles < 0) ? "-" : "+", (cycles < 0) ? -cycles : cycles);
  endfunction

  function crw_op atomic_op(bit [4:0] op, bit [31:0] addr, bit [31:0] data = 0);
    crw_op o = mk(op, addr, data);
    o.data_delay   = 0;
    o.commit_early = 1;
    return o;
  endfunction

  // Known words written by hart 0 and drained
  task automatic settle(bit [31:0] base, int words, int stride = 4);
    for (int i = 0; i < words; i++) begin
      bit [31:0] a = base + stride * i;
      known[a] = model.fresh_value(a, 4);
      h[0].push(mk(CRW_OP_SW, a, known[a]));
    end
    drain(0);
  endtask

  // Returns just after edge cycle and before the agents drive, so an op
  // pushed then is presented in cycle + 1. The cycle must lie ahead.
  task automatic step_to(longint cycle);
    do begin
      @(h[0].vif.cb);
      #0.5;
    end while (crw_log::now < cycle);
  endtask

  task automatic dma_word(bit [31:0] addr, bit [31:0] value, output crw_axi_burst b);
    dma.write_word(addr, value);
    b = dma.master.last_burst;
  endtask

  task automatic reset_now();
    crw_reset_ctl::assert_req = 1;
    while (!env.in_reset) env.cycles(1);
    while (env.in_reset) env.cycles(1);
    env.cycles(2);
    wait_quiet();
    env.axi.wait_idle();
  endtask
endclass

// ---------------------------------------------------------------- write in the cycle of an LR or SC
// Hart 0 takes a reservation with an LR, and another agent writes the other
// word of the granule in the cycle in which hart 0's LR or SC is granted. A
// write in the LR's cycle is ordered before the LR and leaves the
// reservation valid, and a later write is held by the LR's guard until the
// SC, so every SC of an LR round succeeds. In an SC round hart 0 ends the
// guard early with an AMO to another granule, so the write is not held, and
// the SC fails when the write is granted before it and succeeds when the
// write is granted in its cycle or later. The writer is a one-word DMA
// beat, seen through B one cycle after its grant, or a store of hart 1,
// seen through its FENCE W, accepted in the cycle after the grant. Both
// words are read back by all three agents after each round.
class crw_test_write_same_cycle extends crw_test_rules;
  localparam int ROUNDS    = 40;
  localparam int LEAD      = 10;
  localparam int SC_GAP    = 12;
  localparam int MIN_SAME  = 2;

  int dma_lead;
  int same[2][2];
  int rounds_of[2][2];

  function new(crw_env env);
    super.new(env);
  endfunction

  // The DMA port's latency is not part of the specification, so it is
  // measured at a free bank and used only to place the beats. Every check
  // works from the grant cycles seen at the ports.
  task automatic measure_dma();
    crw_axi_burst b;
    longint       call;
    longint       at;
    bit [31:0]    a = AREA + 32'h3f00;
    call = crw_log::now + 2;
    step_to(call);
    dma_word(a, model.fresh_value(a, 4), b);
    wait_burst_edge(b, at);
    dma_lead = at - 1 - call;
    crw_log::note($sformatf("one-word DMA write granted %0d cycles after it was started", dma_lead));
  endtask

  task automatic write_other(bit by_dma, bit [31:0] addr, bit [31:0] value, crw_op st, crw_op fe,
                             output crw_axi_burst b);
    b = null;
    if (by_dma) dma_word(addr, value, b);
    else begin
      h[1].push(st);
      h[1].push(fe);
    end
  endtask

  task automatic round(int n, bit at_sc, bit by_dma, int shift);
    bit [31:0]    granule = AREA + 32'h40 * n;
    bit [31:0]    word    = granule + 4 * ((n / 8) % 2);
    bit [31:0]    other   = word ^ 32'h4;
    bit [31:0]    value   = model.fresh_value(other, 4);
    crw_op        lr      = atomic_op(CRW_OP_LR, word);
    crw_op        sc      = atomic_op(CRW_OP_SC, word, model.fresh_value(word, 4));
    crw_op        amo     = atomic_op(CRW_OP_AMOADD, granule + 16, 1);
    crw_op        st      = mk(CRW_OP_SW, other, value);
    crw_op        fe      = fence(4'b0001, 4'b0001);
    crw_op        paced   = at_sc ? sc : lr;
    crw_axi_burst b;
    longint       op_edge;
    longint       write_edge;
    longint       done_at;
    longint       write_grant;
    longint       op_grant;
    bit [31:0]    expected;

    st.data_delay   = 0;
    st.commit_delay = 0;
    if (at_sc) begin
      h[0].exec(lr);
      h[0].exec(amo);
    end

    // an op pushed at edge x is accepted in x + 1 and granted in x + 3, a
    // store of hart 1 is granted in x + 5 and a DMA beat in x + dma_lead
    op_edge    = crw_log::now + LEAD;
    write_edge = by_dma ? op_edge + 3 + shift - dma_lead : op_edge - 2 + shift;
    if (write_edge < op_edge) begin
      step_to(write_edge);
      write_other(by_dma, other, value, st, fe, b);
      step_to(op_edge);
      h[0].push(paced);
    end else begin
      step_to(op_edge);
      h[0].push(paced);
      if (write_edge > op_edge) step_to(write_edge);
      write_other(by_dma, other, value, st, fe, b);
    end
    h[0].wait_done(paced);
    if (!at_sc) begin
      wait_edge(lr.t_rsp + SC_GAP);
      h[0].exec(sc);
    end
    if (by_dma) begin
      wait_burst_edge(b, done_at);
      write_grant = done_at - 1;
    end else begin
      h[1].wait_done(fe);
      write_grant = fe.t_issue - 1;
    end
    op_grant = paced.t_rsp - 2;

    if (at_sc) begin
      check_op("write of another agent granted inside the guard that the AMO ended", sc,
               write_grant > amo.t_rsp - 2, $sformatf("after cycle %0d", amo.t_rsp - 2),
               $sformatf("cycle %0d", write_grant));
      check_value($sformatf("SC with a write to the other word granted %0d cycles after it", write_grant - op_grant),
                  0, sc, (write_grant >= op_grant) ? 0 : 1, sc.rdata);
    end else begin
      check_value($sformatf("SC after a write to the other word granted %0d cycles after the LR", write_grant - op_grant),
                  0, sc, 0, sc.rdata);
      if (write_grant > op_grant)
        check_op("write granted inside the LR's guard", sc, write_grant > sc.t_rsp - 2,
                 $sformatf("after cycle %0d", sc.t_rsp - 2), $sformatf("cycle %0d", write_grant));
    end
    if (write_grant == op_grant) same[at_sc][by_dma]++;
    rounds_of[at_sc][by_dma]++;

    expected = (sc.rdata == 0) ? sc.sdata : known[word];
    known[word]  = expected;
    known[other] = value;
    check_word_everywhere("word of the LR and SC read back", word, expected);
    check_word_everywhere("word of the other agent's write read back", other, value);
    crw_log::note($sformatf("round %0d: %s write granted in the %s grant cycle %s, SC answered %0d",
                            n, by_dma ? "DMA" : "hart 1", at_sc ? "SC" : "LR", offset(write_grant - op_grant), sc.rdata));
    wait_quiet();
    env.axi.wait_idle();
  endtask

  virtual task body();
    settle(AREA, ROUNDS * 16);
    h[0].gap_pct          = 0;
    h[1].gap_pct          = 0;
    h[0].commit_delay_max = 0;
    h[1].commit_delay_max = 0;
    measure_dma();
    for (int n = 0; n < ROUNDS; n++) round(n, n % 2, (n / 2) % 2, (n / 4) % 5 - 2);
    for (int k = 0; k < 2; k++) begin
      for (int w = 0; w < 2; w++) begin
        expect_true(same[k][w] >= MIN_SAME, $sformatf("too few %s writes granted in the cycle of the %s",
                    w ? "DMA" : "hart 1", k ? "SC" : "LR"), 0, AREA, $sformatf("%0d or more", MIN_SAME),
                    $sformatf("%0d of %0d", same[k][w], rounds_of[k][w]));
        crw_log::note($sformatf("%s write in the cycle of the %s: %0d of %0d rounds", w ? "DMA" : "hart 1",
                                k ? "SC" : "LR", same[k][w], rounds_of[k][w]));
      end
    end
  endtask
endclass

// ---------------------------------------------------------------- FENCE behind a held atomic
// Hart 1 arms a guard with an LR, and hart 0 issues an AMO or an SC to the
// granule, which the guard holds, then a FENCE with R in its successor set
// and a load of a word X in another bank. Hart 1 then ends the guard with an
// AMOSWAP of a new value to X, whose write is granted in E. Hart 0's atomic
// is offered from E + 1, unless a load of X holds the slot in E + 1 after
// losing X's bank to the AMOSWAP. Its grant G is its first offer for an SC
// and two cycles later for an AMO, whose fill is granted in the first
// offer. A FENCE with W in its predecessor set is accepted in G + 1, when
// the atomic's slot is free. In some rounds a load of the atomic's word sits
// between the atomic and the FENCE. It waits for the atomic and answers in
// L, and with R in the predecessor set it keeps the barrier pending longer.
//
// The barrier ends in P, the second cycle after the latest of the FENCE's
// acceptance, G and, with R in the predecessor set, L. The load of X is
// pushed with the FENCE or at a swept cycle after the AMOSWAP. Accepted
// before P - 1 it waits and replays in P + 1, so it answers in P + 3.
// Accepted in P - 1 or later it does not wait and answers two cycles after
// its acceptance. Both kinds must occur in each test.
class crw_test_fence_after_atomic extends crw_test_rules;
  localparam int WAIT      = 14;
  localparam int DELAYS    = 14;
  localparam int ROUNDS    = 6 * DELAYS;
  localparam int MIN_KIND  = 2;

  bit w_pred;
  int waited;
  int in_last;
  int after_end;

  function new(crw_env env, bit w_pred);
    super.new(env);
    this.w_pred = w_pred;
  endfunction

  // without W in the predecessor set: AMOADD and FENCE R,R, SC and FENCE R,R,
  // AMOSWAP and FENCE R,RW; with it: AMOADD and FENCE RW,RW, SC and
  // FENCE.TSO, AMOOR and FENCE W,R
  task automatic round(int n, int kind, bit middle, int delay);
    bit [31:0] granule = AREA + 32'h1000 + 32'h40 * n;
    bit [31:0] lr_word = granule + 4 * (n % 2);
    bit [31:0] at_word = granule + 4 * ((n / 3) % 2);
    bit [31:0] target  = AREA + 32'h2800 + 32'h40 * n + 4 * (2 + n % 6);
    bit [31:0] value   = model.fresh_value(target, 4);
    crw_op     lr      = atomic_op(CRW_OP_LR, lr_word);
    crw_op     swap    = atomic_op(CRW_OP_AMOSWAP, target, value);
    crw_op     mid     = mk(CRW_OP_LW, at_word);
    crw_op     ld      = mk(CRW_OP_LW, target);
    crw_op     held;
    crw_op     fe;
    crw_op     ahead;
    bit        r_pred;
    longint    swap_edge;
    longint    guard_end;
    longint    offered;
    longint    grant;
    longint    latest;
    longint    ends;
    longint    expected;
    string     how;

    case (kind)
      0: begin held = atomic_op(CRW_OP_AMOADD, at_word, 3);           fe = fence(4'b0010, 4'b0010); end
      1: begin held = atomic_op(CRW_OP_SC, at_word, $urandom());      fe = fence(4'b0010, 4'b0010); end
      2: begin held = atomic_op(CRW_OP_AMOSWAP, at_word, $urandom()); fe = fence(4'b0010, 4'b0011); end
      3: begin held = atomic_op(CRW_OP_AMOADD, at_word, 5);           fe = fence(4'b0011, 4'b0011); end
      4: begin held = atomic_op(CRW_OP_SC, at_word, $urandom());      fe = fence(4'b0011, 4'b0011);
               fe.op = CRW_OP_FENCE_TSO; end
      default: begin held = atomic_op(CRW_OP_AMOOR, at_word, 32'h100); fe = fence(4'b0001, 4'b0010); end
    endcase
    r_pred = fe.pred[CRW_FENCE_R_BIT] || fe.op == CRW_OP_FENCE_TSO;
    ahead  = middle ? mid : held;

    h[1].exec(lr);
    h[0].push(held);
    if (middle) h[0].push(mid);
    h[0].push(fe);
    if (delay < 0) h[0].push(ld);
    swap_edge = lr.t_rsp + WAIT;
    step_to(swap_edge);
    h[1].push(swap);
    if (delay >= 0) begin
      if (delay > 0) step_to(swap_edge + delay);
      h[0].push(ld);
    end
    h[0].wait_quiet();
    h[1].wait_quiet();

    // end of the barrier
    grant  = held.t_rsp - 2;
    latest = (fe.t_issue > grant) ? fe.t_issue : grant;
    if (middle && r_pred && mid.t_rsp > latest) latest = mid.t_rsp;
    ends = latest + 2;

    // A load of X accepted in E has lost X's bank to the AMOSWAP's write
    // grant and is granted in E + 1, so it holds the slot in E + 1. A held
    // AMO is offered for its fill first and is granted its write two
    // cycles after the fill.
    guard_end = swap.t_rsp - 2;
    offered   = (ld.t_issue == guard_end) ? guard_end + 2 : guard_end + 1;
    if (crw_is_amo(held.op)) offered += 2;
    check_op("held atomic not granted in the first cycle it could take the slot after the guard ended", held,
             grant == offered, $sformatf("cycle %0d (E %s)", offered, offset(offered - guard_end)),
             $sformatf("cycle %0d (E %s)", grant, offset(grant - guard_end)));
    if (w_pred)
      check_op("FENCE with W in its predecessor set not accepted when the atomic's slot was freed", fe,
               fe.t_issue == grant + 1, $sformatf("cycle %0d", grant + 1), $sformatf("cycle %0d", fe.t_issue));
    else
      check_op("FENCE R behind a held atomic not accepted at once", fe, fe.t_issue == ahead.t_issue + 1,
               $sformatf("cycle %0d", ahead.t_issue + 1), $sformatf("cycle %0d", fe.t_issue));
    if (delay < 0 && !middle)
      check_op("load behind the FENCE not accepted in the next cycle", ld, ld.t_issue == fe.t_issue + 1,
               $sformatf("cycle %0d", fe.t_issue + 1), $sformatf("cycle %0d", ld.t_issue));

    // wait or no wait by the acceptance cycle
    if (ld.t_issue < ends - 1) begin
      expected = ends + 3;
      how      = "accepted before the barrier's last pending cycle, replayed in the cycle after its end";
      waited++;
    end else begin
      expected = ld.t_issue + 2;
      if (ld.t_issue == ends - 1) begin
        how = "accepted in the barrier's last pending cycle, no wait";
        in_last++;
      end else begin
        how = "accepted after the barrier ended, no wait";
        after_end++;
      end
    end
    check_op({"load behind the FENCE ", how}, ld, ld.t_rsp == expected,
             $sformatf("cycle %0d (G %s, barrier ends in G %s)", expected, offset(expected - grant), offset(ends - grant)),
             $sformatf("cycle %0d (G %s, accepted in G %s)", ld.t_rsp, offset(ld.t_rsp - grant), offset(ld.t_issue - grant)));
    check_value("load behind the FENCE and the held atomic", 0, ld, value, ld.rdata);
    crw_log::note($sformatf("round %0d: %s held %0d cycles, %s%s accepted in G %s, barrier ends in G %s, load in G %s answered in G %s",
                            n, held.name(), held.t_rsp - held.t_issue, middle ? "load of its word, " : "", fe.name(),
                            offset(fe.t_issue - grant), offset(ends - grant), offset(ld.t_issue - grant),
                            offset(ld.t_rsp - grant)));
    wait_quiet();
  endtask

  virtual task body();
    int start = $urandom_range(0, ROUNDS - 1);
    settle(AREA + 32'h1000, ROUNDS * 16);
    settle(AREA + 32'h2800, ROUNDS * 16);
    h[0].gap_pct          = 0;
    h[1].gap_pct          = 0;
    h[0].commit_delay_max = 0;
    h[1].commit_delay_max = 0;

    // every kind, with and without the middle load, at every delay
    for (int n = 0; n < ROUNDS; n++) begin
      int k = (n + start) % ROUNDS;
      round(n, 3 * w_pred + k % 3, (k / 3) % 2, k / 6 - 1);
    end
    expect_true(waited >= MIN_KIND, "too few loads accepted before the barrier's last pending cycle", 0, AREA,
                $sformatf("%0d or more", MIN_KIND), $sformatf("%0d of %0d", waited, ROUNDS));
    expect_true(in_last >= MIN_KIND, "too few loads accepted in the barrier's last pending cycle", 0, AREA,
                $sformatf("%0d or more", MIN_KIND), $sformatf("%0d of %0d", in_last, ROUNDS));
    crw_log::note($sformatf("loads accepted before the last pending cycle: %0d, in it: %0d, after the end: %0d",
                            waited, in_last, after_end));
  endtask
endclass

// ---------------------------------------------------------------- LR in the cycle a guard ends
// Hart 1's LR arms a guard that runs out in L + 62 or is ended by its SC in
// R - 2, and hart 0's LR to the other word of the granule is granted near
// that cycle E. Granted before E it finds the guard active and arms none.
// Granted in E or later it arms its own guard, which must hold a DMA beat
// to the granule, started after that LR's response, until hart 0's SC is
// granted in E0 and then grant it by E0 + 3, and the SC succeeds. An
// unguarded beat is granted before the SC, which then fails, and so does
// any SC of hart 0 whose LR came before hart 1's SC wrote the granule.
class crw_test_guard_end_lr extends crw_test_rules;
  localparam int ROUNDS    = 30;
  localparam int RUN_OUT   = 62;
  localparam int DMA_BOUND = 3;
  localparam int SC_GAP    = 20;
  localparam int MIN_SAME  = 2;

  int same[2];
  int armed_rounds;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, bit by_sc, int shift);
    bit [31:0]    granule = AREA + 32'h2000 + 32'h40 * n;
    bit [31:0]    word1   = granule + 4 * (n % 2);
    bit [31:0]    word0   = word1 ^ 32'h4;
    bit [31:0]    beat    = granule + 4 * ((n / 2) % 2);
    crw_op        lr1     = atomic_op(CRW_OP_LR, word1);
    crw_op        sc1     = atomic_op(CRW_OP_SC, word1, model.fresh_value(word1, 4));
    crw_op        lr0     = atomic_op(CRW_OP_LR, word0);
    crw_op        sc0;
    crw_axi_burst b;
    longint       ends;
    longint       lr_grant;
    longint       sc_grant;
    longint       done_at;
    longint       beat_grant;
    bit           armed;

    h[1].exec(lr1);
    // both are granted two cycles after their acceptance
    if (by_sc) begin
      step_to(lr1.t_rsp + 10);
      if (shift < 0) begin
        h[0].push(lr0);
        step_to(crw_log::now - shift);
        h[1].push(sc1);
      end else begin
        h[1].push(sc1);
        if (shift > 0) step_to(crw_log::now + shift);
        h[0].push(lr0);
      end
    end else begin
      step_to(lr1.t_rsp + RUN_OUT - 3 + shift);
      h[0].push(lr0);
    end
    h[0].wait_done(lr0);
    dma_word(beat, model.fresh_value(beat, 4), b);
    wait_edge(lr0.t_rsp + SC_GAP);
    sc0 = atomic_op(CRW_OP_SC, word0, model.fresh_value(word0, 4));
    h[0].exec(sc0);
    wait_burst_edge(b, done_at);
    h[1].wait_quiet();

    ends       = by_sc ? sc1.t_rsp - 2 : lr1.t_rsp + RUN_OUT;
    lr_grant   = lr0.t_rsp - 2;
    sc_grant   = sc0.t_rsp - 2;
    beat_grant = done_at - 1;
    armed      = lr_grant >= ends;

    if (armed) begin
      check_op("DMA beat granted inside the guard of an LR granted as the other guard ended", sc0,
               beat_grant > sc_grant, $sformatf("after cycle %0d", sc_grant), $sformatf("cycle %0d", beat_grant));
      check_op("DMA beat granted late after the end of the guard", sc0, beat_grant <= sc_grant + DMA_BOUND,
               $sformatf("by cycle %0d", sc_grant + DMA_BOUND), $sformatf("cycle %0d", beat_grant));
      check_value("SC of an LR granted as the other guard ended", 0, sc0, 0, sc0.rdata);
      armed_rounds++;
    end else begin
      check_value("SC of an LR granted while the other guard was active", 0, sc0,
                  (by_sc || beat_grant < sc_grant) ? 1 : 0, sc0.rdata);
    end
    if (by_sc) check_value("SC of the first guard's hart", 1, sc1, 0, sc1.rdata);
    if (lr_grant == ends) same[by_sc]++;
    crw_log::note($sformatf("round %0d: guard %s in E, LR of hart 0 granted in E %s, DMA beat in E %s, SC of hart 0 in E %s answered %0d",
                            n, by_sc ? "ended by SC" : "ran out", offset(lr_grant - ends), offset(beat_grant - ends),
                            offset(sc_grant - ends), sc0.rdata));
    wait_quiet();
    env.axi.wait_idle();
  endtask

  virtual task body();
    settle(AREA + 32'h2000, ROUNDS * 16);
    h[0].gap_pct          = 0;
    h[1].gap_pct          = 0;
    h[0].commit_delay_max = 0;
    h[1].commit_delay_max = 0;
    for (int n = 0; n < ROUNDS; n++) round(n, n % 2, (n / 2) % 5 - 2);
    for (int k = 0; k < 2; k++)
      expect_true(same[k] >= MIN_SAME, $sformatf("too few LRs granted in the cycle the guard %s",
                  k ? "was ended by the SC" : "ran out"), 0, AREA + 32'h2000, $sformatf("%0d or more", MIN_SAME),
                  $sformatf("%0d", same[k]));
    crw_log::note($sformatf("LR granted as the guard ran out: %0d rounds, as the SC ended it: %0d rounds, %0d guards armed",
                            same[0], same[1], armed_rounds));
  endtask
endclass

// ---------------------------------------------------------------- bank arbitration order
// Loads of both harts and one DMA write beat meet at one bank after reset.
// The beat is held by a guard of hart 1 on a granule with one word in that
// bank, and hart 1 ends the guard with its SC to the other word in E, so
// the beat requests the bank from E + 1 until its grant. The harts' loads
// request it from their acceptance until their grant, two cycles before
// their response, and nothing else uses the bank. In every cycle from reset
// on, the highest agent in the round-robin order that requests must be
// granted, and the order rotates only on a grant. The order starts at hart
// 0 after reset and is carried over the idle cycles between rounds.
class crw_test_bank_rotation extends crw_test_rules;
  localparam int BANK   = 6;
  localparam int ROUNDS = 48;
  localparam int PORT   = CRW_DMA;

  string  agent_name[4] = '{"hart 0", "hart 1", "AXI port", "none"};
  int     top;
  int     all_three[3];
  int     starts[3];
  int     pairs[3][3];
  int     checked;
  bit     from_reset;
  bit     any_request;
  int     last_count;
  longint judged_to;
  longint req[3][$];
  longint grant_of[longint];
  crw_op  loads[2][$];

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] row(int hart, int k);
    return AREA + 32'h4000 + 32'h400 * hart + 32 * k + 4 * BANK;
  endfunction

  // Every cycle since the last one judged, idle ones included, where agent 3
  // is none
  function void judge(longint last, longint port_from, longint port_to, int n);
    longint first = judged_to + 1;
    for (longint t = first; t <= last; t++) begin
      bit asks[3];
      int expected = 3;
      int seen     = grant_of.exists(t) ? grant_of[t] : 3;
      int count    = 0;
      for (int a = 0; a < 2; a++) begin
        asks[a] = 0;
        for (int i = 0; i < req[a].size(); i += 2) if (t >= req[a][i] && t <= req[a][i + 1]) asks[a] = 1;
      end
      asks[PORT] = t >= port_from && t <= port_to;
      for (int k = 0; k < 3; k++) begin
        int a = (top + k) % 3;
        if (asks[a]) begin
          count++;
          if (expected == 3) expected = a;
        end
      end
      if (count == 3) all_three[top]++;
      if (count == 2) begin
        for (int a = 0; a < 3; a++) if (!asks[a]) pairs[top][a]++;
      end
      if (count > 0) checked++;
      if (count > 1 && last_count == 0) starts[top]++;
      if (count > 0 && !any_request) begin
        any_request = 1;
        if (count == 3 && top == 0) from_reset = 1;
      end
      last_count = count;
      crw_log::checks++;
      if (seen != expected)
        crw_log::fail("bank grant out of the round-robin order", seen < 2 ? seen : CRW_DMA, 0, "grant",
                      AREA + 4 * BANK, $sformatf("%s granted (round %0d, cycle %0d, %s first, requests %0d%0d%0d)",
                      agent_name[expected], n, t, agent_name[top], asks[0], asks[1], asks[2]),
                      agent_name[seen]);
      if (seen != 3) top = (seen + 1) % 3;
    end
    judged_to = last;
  endfunction

  task automatic push_loads(int hart, longint at, int count, int n);
    step_to(at);
    for (int i = 0; i < count; i++) begin
      crw_op o = mk(CRW_OP_LW, row(hart, (n + i) % 16));
      loads[hart].push_back(o);
      h[hart].push(o);
    end
  endtask

  task automatic round(int n, int count0, int count1, int start0, int start1);
    bit [31:0]    granule = AREA + 32'h3000 + 32'h40 * n + 4 * BANK;
    bit [31:0]    held    = granule;
    bit [31:0]    lr_word = granule + 4;
    crw_op        lr      = atomic_op(CRW_OP_LR, lr_word);
    crw_op        sc      = atomic_op(CRW_OP_SC, lr_word, model.fresh_value(lr_word, 4));
    crw_axi_burst b;
    longint       ends;
    longint       done_at;
    longint       port_grant;
    longint       last;

    for (int a = 0; a < 3; a++) req[a].delete();
    for (int k = 0; k < 2; k++) loads[k].delete();
    grant_of.delete();
    h[1].exec(lr);
    dma_word(held, model.fresh_value(held, 4), b);
    wait_edge(lr.t_rsp + 16);
    h[1].push(sc);
    while (!sc.issued) @(h[0].vif.cb);

    // the SC is granted two cycles after its acceptance
    ends = sc.t_issue + 2;
    fork
      push_loads(0, ends + start0, count0, n);
      push_loads(1, ends + start1, count1, n);
    join
    h[0].wait_quiet();
    h[1].wait_quiet();
    wait_burst_edge(b, done_at);

    ends       = sc.t_rsp - 2;
    port_grant = done_at - 1;
    check_value("SC of the guard holding the DMA beat", 1, sc, 0, sc.rdata);
    check_op("held DMA beat granted before the guard ended", sc, port_grant > ends,
             $sformatf("after cycle %0d", ends), $sformatf("cycle %0d", port_grant));
    grant_of[port_grant] = PORT;
    last = port_grant;
    for (int k = 0; k < 2; k++) begin
      foreach (loads[k][i]) begin
        crw_op  o = loads[k][i];
        longint g = o.t_rsp - 2;
        req[k].push_back(o.t_issue);
        req[k].push_back(g);
        if (g > last) last = g;
        crw_log::checks++;
        if (grant_of.exists(g))
          crw_log::fail("two grants at one bank in one cycle", k, o.tag, o.name(), o.addr,
                        "one grant", $sformatf("%s and hart %0d in cycle %0d", agent_name[grant_of[g]], k, g));
        else grant_of[g] = k;
      end
    end
    judge(last, ends + 1, port_grant, n);
    crw_log::note($sformatf("round %0d: loads %0d and %0d from E + %0d and E + %0d, grants from E + 1:%s",
                            n, count0, count1, start0 + 1, start1 + 1, order_text(ends + 1, last)));
    wait_quiet();
    env.axi.wait_idle();
  endtask

  function string order_text(longint first, longint last);
    string s = "";
    for (longint t = first; t <= last; t++)
      s = {s, " ", grant_of.exists(t) ? (grant_of[t] == PORT ? "A" : $sformatf("%0d", grant_of[t])) : "-"};
    return s;
  endfunction

  virtual task body();
    settle(row(0, 0), 16, 32);
    settle(row(1, 0), 16, 32);
    settle(AREA + 32'h3000 + 4 * BANK + 4, ROUNDS, 32'h40);
    reset_now();
    top       = 0;
    judged_to = crw_log::now;
    h[0].gap_pct          = 0;
    h[1].gap_pct          = 0;
    h[0].commit_delay_max = 0;
    h[1].commit_delay_max = 0;
    for (int n = 0; n < ROUNDS; n++) begin
      int count0 = (n < 6) ? 1 + n % 3 : $urandom_range(0, 4);
      int count1 = (n < 6) ? 1 + (n / 3) : $urandom_range(0, 4);
      int start0 = (n < 6 || $urandom_range(0, 2) > 0) ? 0 : $urandom_range(1, 3);
      int start1 = (n < 6 || $urandom_range(0, 2) > 0) ? 0 : $urandom_range(1, 3);
      round(n, count0, count1, start0, start1);
    end
    expect_true(from_reset, "first round after reset without all three agents in its first cycle", 0,
                AREA + 4 * BANK, "three requests", "fewer");
    for (int p = 0; p < 3; p++) begin
      expect_true(all_three[p] > 0, $sformatf("no cycle with all three agents requesting and %s first", agent_name[p]),
                  0, AREA + 4 * BANK, "one or more", "none");
      expect_true(starts[p] > 0, $sformatf("no round starting after idle cycles with %s first", agent_name[p]),
                  0, AREA + 4 * BANK, "one or more", "none");
      crw_log::note($sformatf("%s first: %0d cycles with three requests, pairs without hart 0 %0d, hart 1 %0d, AXI %0d, %0d round starts",
                              agent_name[p], all_three[p], pairs[p][0], pairs[p][1], pairs[p][2], starts[p]));
    end
    crw_log::note($sformatf("%0d cycles with a request checked against the round-robin order", checked));
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_rules(string name, crw_env env);
  case (name)
    "write_same_cycle":   begin crw_test_write_same_cycle t = new(env);   return t; end
    "fence_r_atomic":     begin crw_test_fence_after_atomic t = new(env, 0); return t; end
    "fence_rw_atomic":    begin crw_test_fence_after_atomic t = new(env, 1); return t; end
    "guard_end_lr":       begin crw_test_guard_end_lr t = new(env);       return t; end
    "bank_rotation":      begin crw_test_bank_rotation t = new(env);      return t; end
    default: return null;
  endcase
endfunction
