// ============================================================================
// crw_tests_guard.svh : LR guard tests against held atomics
// ============================================================================

// ---------------------------------------------------------------- held atomic against a repeated LR
// Hart 0 arms a guard with an LR, and an AMO or SC of hart 1 to the other
// word of the granule is held by it. Hart 0 ends the guard with a second LR
// to the granule. The held op is still waiting, so that LR must arm no guard,
// and the held op is offered in the cycle after the guard ends. Nothing else
// uses its bank, so an SC is granted there and answers one cycle after the
// second LR, and an AMO has its fill granted there and its write two cycles
// later, so it answers three cycles after the second LR. Hart 0's SC comes well after that and fails when the held op
// wrote the granule. The SC of hart 1 succeeds in the rounds in which hart 1
// took a reservation before hart 0's first LR, and fails in the others.
class crw_test_held_atomic_guard extends crw_test_gaps;
  localparam int SECOND_LR_GAP = 15;
  localparam int SC_GAP        = 20;

  function new(crw_env env);
    super.new(env);
  endfunction

  function crw_op atomic_op(bit [4:0] op, bit [31:0] addr, bit [31:0] data = 0);
    crw_op o = mk(op, addr, data);
    o.data_delay   = 0;
    o.commit_early = 1;
    return o;
  endfunction

  // kind 0: AMOADD, 1: SC with a reservation of hart 1, 2: SC without one
  task automatic round(int n, int kind);
    bit [31:0] granule = 32'h100 + 32'h108 * n;
    bit [31:0] other   = granule + 32'h800;
    crw_op     first   = atomic_op(CRW_OP_LR, granule);
    crw_op     second  = atomic_op(CRW_OP_LR, granule);
    crw_op     sc      = atomic_op(CRW_OP_SC, granule, 32'h55);
    crw_op     held;
    bit        held_writes;

    // hart 1 reservation, its guard ended by its own AMO elsewhere
    if (kind == 1) begin
      h[1].exec(atomic_op(CRW_OP_LR, granule + 4));
      h[1].exec(atomic_op(CRW_OP_AMOADD, other, 1));
    end

    held        = (kind == 0) ? atomic_op(CRW_OP_AMOADD, granule + 4, 1)
                              : atomic_op(CRW_OP_SC, granule + 4, $urandom());
    held_writes = kind != 2;

    h[0].exec(first);
    h[1].push(held);

    wait_edge(first.t_rsp + SECOND_LR_GAP);
    h[0].exec(second);
    wait_edge(second.t_rsp + SC_GAP);
    h[0].exec(sc);
    h[1].wait_done(held);

    begin
      longint rsp = second.t_rsp + (crw_is_amo(held.op) ? 3 : 1);
      check_op("held op not granted in the cycle after the guard ended", held, held.t_rsp == rsp,
               $sformatf("response in cycle %0d", rsp), $sformatf("cycle %0d", held.t_rsp));
    end
    if (kind != 0) check_value("SC of hart 1 held by the guard", 1, held, held_writes ? 0 : 1, held.rdata);
    check_value("SC of hart 0 after the held op", 0, sc, held_writes ? 1 : 0, sc.rdata);
    crw_log::note($sformatf("round %0d: %s of hart 1 answered %0d cycles after the second LR, SC of hart 0 answered %0d",
                            n, held.name(), held.t_rsp - second.t_rsp, sc.rdata));
    wait_quiet();
  endtask

  virtual task body();
    for (int n = 0; n < 6; n++) begin
      bit [31:0] granule = 32'h100 + 32'h108 * n;
      h[0].push(mk(CRW_OP_SW, granule, $urandom()));
      h[0].push(mk(CRW_OP_SW, granule + 4, $urandom()));
      h[0].push(mk(CRW_OP_SW, granule + 32'h800, $urandom()));
    end
    drain(0);
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    for (int n = 0; n < 6; n++) round(n, n % 3);
  endtask
endclass

// ---------------------------------------------------------------- held write at its worst case
// Hart 0's LR arms a guard that runs out in E = L + 62, and a write of
// another agent to its word is held until then. The held write's agent is
// the last one granted at the word's bank before E, so it has the lowest
// priority there in E + 1, and the worst-case traffic of the write timing
// table is offered from E + 1. Against a held DMA beat, hart 1's AMO to the
// word (held too) and hart 0's AMO to another row, committed in E, each
// take a fill and a write grant. Against a held store of hart 1, hart 0's
// AMO committed in E, the DMA beat held with the store, a load of hart 1
// presented in E + 1, a load of hart 0 presented in E + 2 and a second DMA
// beat queued behind the first one each take their turn. The held write,
// whole words in both cases, must be granted after E and by E + 3 for the
// DMA beat and E + 6 for the store.
// The store's grant is seen through hart 1's FENCE W, accepted in the cycle
// after it, and the DMA grant through B, presented in the cycle after it.
class crw_test_guard_held_worst extends crw_test_gaps;
  localparam bit [31:0] AREA        = 32'h0000_c000;
  localparam int        RUN_OUT     = 62;
  localparam int        DMA_BOUND   = 3;
  localparam int        STORE_BOUND = 6;
  localparam int        NO_COMMIT   = 1000;

  int worst[2];

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic step();
    @(h[0].vif.cb);
    #0.5;
  endtask

  task automatic step_to(longint cycle);
    while (crw_log::now < cycle) step();
  endtask

  function bit [31:0] row(int n, int k, int bank);
    return AREA + 32'h1000 + 32'h100 * n + 32 * k + 4 * bank;
  endfunction

  // An AMO of hart 0 committed in cycle c, so it is first offered in c + 1
  task automatic amo_commit_in(crw_op o, longint c);
    o.data_delay   = 0;
    o.commit_early = NO_COMMIT;
    h[0].push(o);
    while (!o.issued) step();
    o.commit_early = c - o.t_issue;
  endtask

  task automatic dma_settle(bit [31:0] addr);
    crw_axi_burst b;
    longint       at;
    dma.write_word(addr, $urandom());
    b = dma.master.last_burst;
    wait_burst_edge(b, at);
    #0.5;
  endtask

  task automatic dma_round(int n);
    int           bank = n % 8;
    bit [31:0]    word = AREA + 32'h100 * n + 4 * bank;
    crw_op        lr   = mk(CRW_OP_LR, word);
    crw_op        amo1 = mk(CRW_OP_AMOADD, word, $urandom());
    crw_op        amo0 = mk(CRW_OP_AMOADD, row(n, 1, bank), $urandom());
    crw_axi_burst held;
    longint       e;
    longint       done_at;
    longint       grant;

    h[0].exec(lr);
    e = lr.t_rsp + RUN_OUT;
    dma_settle(row(n, 0, bank));
    dma.write_word(word, $urandom());
    held = dma.master.last_burst;
    amo1.data_delay = 0;
    h[1].push(amo1);
    amo_commit_in(amo0, e);
    wait_burst_edge(held, done_at);
    h[0].wait_done(amo0);
    h[1].wait_done(amo1);
    grant = done_at - 1;

    check_op("AMO of hart 0 not committed in the guard's last cycle", amo0, amo0.t_commit == e,
             $sformatf("cycle %0d", e), $sformatf("cycle %0d", amo0.t_commit));
    check_value("held DMA write not performed", CRW_DMA, amo0, 32'(CRW_AXI_OKAY), 32'(held.resp));
    check_op("held DMA beat granted before the guard ended", amo0, grant > e,
             $sformatf("after cycle %0d", e), $sformatf("cycle %0d", grant));
    check_op("held DMA beat granted late after the end of the guard", amo0, grant <= e + DMA_BOUND,
             $sformatf("by cycle %0d (E + %0d)", e + DMA_BOUND, DMA_BOUND),
             $sformatf("cycle %0d (E + %0d)", grant, grant - e));
    if (grant - e > worst[0]) worst[0] = grant - e;
    crw_log::note($sformatf("round %0d: held DMA beat granted in E + %0d, AMO of hart 1 in E + %0d, of hart 0 in E + %0d",
                            n, grant - e, amo1.t_rsp - 2 - e, amo0.t_rsp - 2 - e));
    wait_quiet();
    env.axi.wait_idle();
  endtask

  task automatic store_round(int n);
    int           bank  = n % 8;
    bit [31:0]    word  = AREA + 32'h100 * n + 4 * bank;
    crw_op        lr    = mk(CRW_OP_LR, word);
    crw_op        st    = mk(CRW_OP_SW, word, $urandom());
    crw_op        fe    = fence(4'b0001, 4'b0001);
    crw_op        amo0  = mk(CRW_OP_AMOADD, row(n, 1, bank), $urandom());
    crw_op        load0 = mk(CRW_OP_LW, row(n, 5, bank));
    crw_op        load1 = mk(CRW_OP_LW, row(n, 4, bank));
    crw_axi_burst first;
    crw_axi_burst second;
    longint       e;
    longint       grant;
    longint       first_at;
    longint       second_at;

    // last grants at the bank: hart 0, DMA, hart 1
    h[0].exec(lr);
    e = lr.t_rsp + RUN_OUT;
    dma_settle(row(n, 0, bank));
    h[1].exec(mk(CRW_OP_LW, row(n, 2, bank)));

    dma.write_word(word, $urandom());
    first = dma.master.last_burst;
    dma.write_word(row(n, 3, bank), $urandom());
    second = dma.master.last_burst;
    st.data_delay   = 0;
    st.commit_delay = 0;
    h[1].push(st);
    while (!st.committed) step();
    amo_commit_in(amo0, e);

    step_to(e);
    h[1].push(load1);
    h[1].push(fe);
    step();
    h[0].push(load0);
    h[1].wait_done(fe);
    h[0].wait_done(load0);
    wait_burst_edge(first, first_at);
    wait_burst_edge(second, second_at);
    grant = fe.t_issue - 1;

    check_op("AMO of hart 0 not committed in the guard's last cycle", amo0, amo0.t_commit == e,
             $sformatf("cycle %0d", e), $sformatf("cycle %0d", amo0.t_commit));
    check_op("hart 1 load not accepted in E + 1", load1, load1.t_issue == e + 1,
             $sformatf("cycle %0d", e + 1), $sformatf("cycle %0d", load1.t_issue));
    check_op("held store granted before the guard ended", st, grant > e,
             $sformatf("after cycle %0d", e), $sformatf("cycle %0d", grant));
    check_op("held store granted late after the end of the guard", st, grant <= e + STORE_BOUND,
             $sformatf("by cycle %0d (E + %0d)", e + STORE_BOUND, STORE_BOUND),
             $sformatf("cycle %0d (E + %0d)", grant, grant - e));
    if (grant - e > worst[1]) worst[1] = grant - e;
    crw_log::note($sformatf({"round %0d: held store granted in E + %0d, AMO of hart 0 in E + %0d, held DMA beat in E + %0d, ",
                             "load of hart 1 in E + %0d, load of hart 0 in E + %0d, second DMA beat in E + %0d"},
                            n, grant - e, amo0.t_rsp - 2 - e, first_at - 1 - e, load1.t_rsp - 2 - e,
                            load0.t_rsp - 2 - e, second_at - 1 - e));
    wait_quiet();
    env.axi.wait_idle();
  endtask

  virtual task body();
    for (int n = 0; n < 16; n++) begin
      h[0].push(mk(CRW_OP_SW, AREA + 32'h100 * n + 4 * (n % 8), $urandom()));
      for (int k = 0; k < 6; k++) h[0].push(mk(CRW_OP_SW, row(n, k, n % 8), $urandom()));
    end
    drain(0);
    h[0].gap_pct          = 0;
    h[1].gap_pct          = 0;
    h[0].commit_delay_max = 0;
    h[1].commit_delay_max = 0;
    for (int n = 0; n < 16; n++) begin
      if (n % 2 == 0) dma_round(n);
      else store_round(n);
    end
    crw_log::note($sformatf("held DMA beat granted by E + %0d at worst (bound E + %0d), held store by E + %0d (bound E + %0d)",
                            worst[0], DMA_BOUND, worst[1], STORE_BOUND));
  endtask
endclass

// ---------------------------------------------------------------- write behind a held atomic
// Hart 0 runs LR/SC increment loops on a granule. Hart 1 issues an AMO or
// an SC to the granule, which a guard of hart 0 holds, and directly behind
// it a store to the granule and a FENCE W, which is accepted in the cycle
// after the store's grant. The store is committed after the atomic's
// response Ra, so it is a new write, first offered in F, the later of the
// cycle after its commit and the cycle after the atomic's grant. It counts
// as waiting only once a guard holds it, so an LR of hart 0 granted after
// the atomic's grant arms a guard, and that guard holds the store when the
// store is granted after that LR. It is then granted after the guard ends
// in E and by E + 6, and the SC that ends the guard answers 0. A store that
// no guard holds is granted by F + 5. Either way it is granted by F + 74:
// an LR granted in F + 4 at the latest holds it, its guard runs out in
// L + 62 = F + 68, and the store is granted six cycles later.
// The loops vary the SC's distance from its LR, the pause before the next
// LR, the cycle of hart 1's atomic and the word of the store.
class crw_test_guard_next_write extends crw_test_gaps;
  localparam bit [31:0] AREA        = 32'h0000_e000;
  localparam int        RUN_OUT     = 62;
  localparam int        STORE_BOUND = 6;
  localparam int        FREE_BOUND  = 5;
  localparam int        OFFER_BOUND = 74;

  int    pairs = 4;
  crw_op lrs[$];
  crw_op scs[$];
  int    held_rounds;
  int    free_rounds;
  int    worst_held;

  function new(crw_env env);
    super.new(env);
  endfunction

  // A negative pause issues the next LR right behind the SC, so it is
  // committed in the cycle after the SC's response.
  task automatic lrsc_loop(bit [31:0] addr, int hold, int pause, int first_hold = -1);
    crw_op lr = mk(CRW_OP_LR, addr);
    h[0].push(lr);
    for (int k = 0; k < pairs; k++) begin
      crw_op sc;
      crw_op next;
      h[0].wait_done(lr);
      lrs.push_back(lr);
      wait_edge(lr.t_rsp + ((k == 0 && first_hold >= 0) ? first_hold : hold));
      sc = mk(CRW_OP_SC, addr, lr.rdata + 1);
      sc.data_delay = 0;
      h[0].push(sc);
      if (k + 1 < pairs) begin
        next = mk(CRW_OP_LR, addr);
        if (pause >= 0) begin
          h[0].wait_done(sc);
          env.cycles(pause);
        end
        h[0].push(next);
      end
      h[0].wait_done(sc);
      scs.push_back(sc);
      lr = next;
    end
  endtask

  function longint guard_end(int k);
    longint e = scs[k].t_rsp - 2;
    if (lrs[k].t_rsp + RUN_OUT < e) e = lrs[k].t_rsp + RUN_OUT;
    return e;
  endfunction

  // kind 0: AMOADD, 1: AMOSWAP, 2: SC without a reservation
  task automatic round(int n, int kind, int hold, int pause, int delay, bit same_word);
    bit [31:0] granule = AREA + 32'h40 * n;
    bit [4:0]  ops[3]  = '{CRW_OP_AMOADD, CRW_OP_AMOSWAP, CRW_OP_SC};
    crw_op     atom    = mk(ops[kind], granule + 4, $urandom());
    crw_op     st      = mk(CRW_OP_SW, same_word ? granule : granule + 4, $urandom());
    crw_op     fe      = fence(4'b0001, 4'b0001);
    bit        atom_held = 0;
    longint    offer;
    longint    grant;
    int        j = -1;

    lrs.delete();
    scs.delete();
    atom.data_delay  = 0;
    atom.commit_early = 1;
    st.data_delay    = 0;
    st.commit_delay  = 0;
    fork
      lrsc_loop(granule, hold, pause);
      begin
        while (lrs.size() == 0 || !lrs[0].answered) @(h[0].vif.cb);
        wait_edge(lrs[0].t_rsp + delay);
        h[1].push(atom);
        h[1].push(st);
        h[1].push(fe);
        h[1].wait_done(fe);
      end
    join

    // the guard that held the atomic, if any, and the first one that can hold the store
    for (int k = 0; k < pairs; k++)
      if (atom.t_commit + 1 >= lrs[k].t_rsp - 1 && atom.t_commit + 1 <= guard_end(k)) atom_held = 1;
    offer = st.t_commit + 1;
    if (atom.t_rsp - 1 > offer) offer = atom.t_rsp - 1;
    grant = fe.t_issue - 1;
    for (int k = 0; k < pairs && j < 0; k++)
      if (guard_end(k) >= offer && (!atom_held || lrs[k].t_rsp > atom.t_rsp)) j = k;

    check_op("store behind the atomic committed before the atomic's response", st, st.t_commit > atom.t_rsp,
             $sformatf("after cycle %0d", atom.t_rsp), $sformatf("cycle %0d", st.t_commit));
    check_op("store behind a held atomic granted late after its first offer", st, grant <= offer + OFFER_BOUND,
             $sformatf("by cycle %0d (F + %0d)", offer + OFFER_BOUND, OFFER_BOUND),
             $sformatf("cycle %0d (F + %0d)", grant, grant - offer));
    if (j >= 0 && grant > lrs[j].t_rsp - 2) begin
      longint e = guard_end(j);
      check_op("store held by a guard granted before the guard ended", st, grant > e,
               $sformatf("after cycle %0d", e), $sformatf("cycle %0d", grant));
      check_op("store held by a guard granted late after the end of the guard", st, grant <= e + STORE_BOUND,
               $sformatf("by cycle %0d (E + %0d)", e + STORE_BOUND, STORE_BOUND),
               $sformatf("cycle %0d (E + %0d)", grant, grant - e));
      check_value("SC ending the guard that held the store", 0, scs[j], 0, scs[j].rdata);
      if (atom_held) held_rounds++;
      if (grant - e > worst_held) worst_held = grant - e;
      crw_log::note($sformatf("round %0d: %s %sheld, store held by the guard of LR %0d (L = Ra + %0d), granted in E + %0d",
                              n, atom.name(), atom_held ? "" : "not ", j, lrs[j].t_rsp - atom.t_rsp, grant - e));
    end else begin
      check_op("store no guard holds granted late", st, grant <= offer + FREE_BOUND,
               $sformatf("by cycle %0d (F + %0d)", offer + FREE_BOUND, FREE_BOUND),
               $sformatf("cycle %0d (F + %0d)", grant, grant - offer));
      free_rounds++;
      crw_log::note($sformatf("round %0d: %s %sheld, store not held, granted in F + %0d", n, atom.name(),
                              atom_held ? "" : "not ", grant - offer));
    end
    wait_quiet();
  endtask

  // Hart 0's second LR ends the guard while the atomic is held, so its
  // response L2 comes no later than Ra and it arms no guard. The store is
  // then held by nothing, is granted by F + 5 and makes the SC fail.
  task automatic second_lr_round(int n, int kind, bit same_word);
    bit [31:0] granule = AREA + 32'h40 * n;
    bit [4:0]  ops[3]  = '{CRW_OP_AMOADD, CRW_OP_AMOSWAP, CRW_OP_SC};
    crw_op     atom    = mk(ops[kind], granule + 4, $urandom());
    crw_op     st      = mk(CRW_OP_SW, same_word ? granule : granule + 4, $urandom());
    crw_op     fe      = fence(4'b0001, 4'b0001);
    crw_op     first   = mk(CRW_OP_LR, granule);
    crw_op     second  = mk(CRW_OP_LR, granule);
    crw_op     sc;
    longint    offer;
    longint    grant;

    atom.data_delay   = 0;
    atom.commit_early = 1;
    st.data_delay     = 0;
    h[0].exec(first);
    wait_edge(first.t_rsp + 4);
    h[1].push(atom);
    h[1].push(st);
    h[1].push(fe);
    wait_edge(first.t_rsp + 16);
    h[0].exec(second);
    wait_edge(second.t_rsp + 16);
    sc = mk(CRW_OP_SC, granule, second.rdata + 1);
    sc.data_delay = 0;
    h[0].exec(sc);
    h[1].wait_done(fe);
    offer = st.t_commit + 1;
    if (atom.t_rsp - 1 > offer) offer = atom.t_rsp - 1;
    grant = fe.t_issue - 1;

    check_op("atomic held by the first guard not granted after the second LR", atom, atom.t_rsp >= second.t_rsp,
             $sformatf("response in cycle %0d or later", second.t_rsp), $sformatf("cycle %0d", atom.t_rsp));
    check_op("store behind the atomic held by an LR that arms no guard", st, grant <= offer + FREE_BOUND,
             $sformatf("by cycle %0d (F + %0d)", offer + FREE_BOUND, FREE_BOUND),
             $sformatf("cycle %0d (F + %0d)", grant, grant - offer));
    check_value("SC after the store of hart 1 to the granule", 0, sc, 1, sc.rdata);
    free_rounds++;
    crw_log::note($sformatf("round %0d: %s held, second LR in Ra - %0d, store not held, granted in F + %0d",
                            n, atom.name(), atom.t_rsp - second.t_rsp, grant - offer));
    wait_quiet();
  endtask

  virtual task body();
    for (int n = 0; n < 42; n++) begin
      h[0].push(mk(CRW_OP_SW, AREA + 32'h40 * n, 0));
      h[0].push(mk(CRW_OP_SW, AREA + 32'h40 * n + 4, $urandom()));
    end
    drain(0);
    h[0].gap_pct          = 0;
    h[1].gap_pct          = 0;
    h[0].commit_delay_max = 0;
    h[1].commit_delay_max = 0;
    for (int n = 0; n < 36; n++) begin
      int holds[3]  = '{8, 24, 70};
      int pauses[3] = '{-1, 0, 4};
      round(n, n % 3, holds[(n / 3) % 3], pauses[(n / 9) % 3], 2 + 6 * ((n / 27) % 2) + n % 2, (n / 2) % 2);
    end
    for (int n = 36; n < 42; n++) second_lr_round(n, n % 3, n % 2);
    crw_log::note($sformatf("stores behind a held atomic held by the next guard: %0d, stores no guard held: %0d, latest grant E + %0d (bound E + %0d)",
                            held_rounds, free_rounds, worst_held, STORE_BOUND));
  endtask
endclass

// ---------------------------------------------------------------- write stream behind a held store
// Hart 1 writes both words of a granule with a store over its 32-bit
// boundary, which the guard of hart 0's first LR holds until it runs out in
// E0 = L + 62. Behind it hart 1 has a stream of such stores, committed one a
// cycle from E0 + 1, so each write is offered in the cycle after the grant
// of the one before. Each store writes a partial word in both words. Only
// the first of them may count as waiting without being held, and it is
// granted by E0 + 26 (13 cycles for the held store and 13 for it), so every
// later LR of hart 0 arms a guard that holds the stream until its SC, and
// the SC succeeds.
// After each such guard the next write may count again, which can cost one
// LR its guard. Two SCs in a row that fail, of LRs granted after E0 + 26
// and while the stream lasts, break the rule. The end of the stream is seen
// through hart 1's FENCE W.
class crw_test_guard_write_chain extends crw_test_guard_next_write;
  localparam int STREAM    = 48;
  localparam int HOLD      = 6;
  localparam int FIRST     = 76;
  localparam int SETTLED   = 26;
  localparam int NO_COMMIT = 1000;

  function new(crw_env env);
    super.new(env);
    pairs = 10;
  endfunction

  task automatic stream_round(int n);
    bit [31:0] granule = AREA + 32'h1000 + 32'h40 * n;
    crw_op     stores[$];
    crw_op     fe = fence(4'b0001, 4'b0001);
    longint    e0;
    longint    stream_end;
    int        window = 0;
    int        failed_run = 0;
    int        worst_run = 0;
    string     answers = "";

    lrs.delete();
    scs.delete();
    for (int k = 0; k < STREAM; k++) begin
      crw_op s = mk(CRW_OP_SW, granule + 2, model.fresh_value(granule + 2, 4));
      s.data_delay   = 0;
      s.commit_delay = (k == 0) ? 0 : NO_COMMIT;
      stores.push_back(s);
    end
    fork
      lrsc_loop(granule, HOLD, -1, FIRST);
      begin
        while (lrs.size() == 0) @(h[0].vif.cb);
        e0 = lrs[0].t_rsp + RUN_OUT;
        wait_edge(lrs[0].t_rsp + 4);
        foreach (stores[k]) h[1].push(stores[k]);
        h[1].push(fe);
        wait_edge(e0 - 1);
        #0.5;
        foreach (stores[k]) begin
          if (k == 0) continue;
          if (stores[k].answered) stores[k].commit_at = e0;
          else stores[k].commit_delay = 0;
        end
        h[1].wait_done(fe);
      end
    join
    stream_end = fe.t_issue - 1;

    check_op("first store of the stream not committed inside the guard", stores[0], stores[0].committed &&
             stores[0].t_commit < e0, $sformatf("before cycle %0d", e0), $sformatf("cycle %0d", stores[0].t_commit));
    for (int k = 0; k < pairs; k++) begin
      if (lrs[k].t_rsp - 2 <= e0 + SETTLED || scs[k].t_rsp - 2 >= stream_end) continue;
      window++;
      answers = {answers, $sformatf(" L0+%0d:%0d", lrs[k].t_rsp - lrs[0].t_rsp, scs[k].rdata)};
      if (scs[k].rdata == 1) failed_run++;
      else failed_run = 0;
      if (failed_run > worst_run) worst_run = failed_run;
    end
    expect_true(window >= 3, "too few LR/SC loops while the stream lasts", 0, granule, "3 or more",
                $sformatf("%0d", window));
    expect_true(worst_run < 2, "SCs failing in a row while a write stream follows a held store", 0, granule,
                "at most one failure in a row", $sformatf("%0d in a row, answers%s", worst_run, answers));
    crw_log::note($sformatf("round %0d: stream ended in E0 + %0d, %0d loops inside, SC answers (LR response, answer)%s",
                            n, stream_end - e0, window, answers));
    wait_quiet();
  endtask

  virtual task body();
    h[0].push(mk(CRW_OP_SW, AREA + 32'h1000, 0));
    h[0].push(mk(CRW_OP_SW, AREA + 32'h1004, 0));
    for (int n = 1; n < 4; n++) begin
      h[0].push(mk(CRW_OP_SW, AREA + 32'h1000 + 32'h40 * n, 0));
      h[0].push(mk(CRW_OP_SW, AREA + 32'h1004 + 32'h40 * n, 0));
    end
    drain(0);
    h[0].gap_pct          = 0;
    h[1].gap_pct          = 0;
    h[0].commit_delay_max = 0;
    h[1].commit_delay_max = 0;
    for (int n = 0; n < 4; n++) stream_round(n);
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_guard(string name, crw_env env);
  case (name)
    "held_atomic_guard": begin crw_test_held_atomic_guard t = new(env); return t; end
    "guard_held_worst":  begin crw_test_guard_held_worst t = new(env);  return t; end
    "guard_next_write":  begin crw_test_guard_next_write t = new(env);  return t; end
    "guard_write_chain": begin crw_test_guard_write_chain t = new(env); return t; end
    default: return null;
  endcase
endfunction
