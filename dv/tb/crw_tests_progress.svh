// ============================================================================
// crw_tests_progress.svh : LR/SC progress under streamed writes
// ============================================================================

// ---------------------------------------------------------------- LR/SC loop against write streams
// One hart runs a constrained LR/SC loop on a granule, round after round,
// while another agent writes the granule in every cycle it can: the DMA port
// with narrow and full beats while the other hart loads from the same banks,
// the other hart with stores that write both words of the granule, the other
// hart with SCs that fail, or the other hart with both. Failing SCs alone
// write nothing, so only the last kind shows a guard missing after one.
//
// Each loop must succeed by its second attempt (interface specification,
// sections 5.4 and 5.6). An LR that performs while no write to the granule
// counts as waiting arms a guard, and its SC, granted well inside the 64
// cycles of the guard, ends that guard with the reservation intact, so the
// loop succeeds. A write counts as waiting only while a guard holds it or as
// the next write of the same agent after a held one. With E the grant of the
// SC that ended the last guard, a held DMA beat is granted by E + 5 and a held
// store by E + 7, and that agent's next write, offered one cycle later, is
// granted by its 5th or 7th cycle of offer, so nothing counts as waiting after
// E + 14. A held SC is granted sooner. The next LR is presented after the SC
// response in E + 2, committed a cycle after its acceptance and granted from
// the cycle after its commit, so it performs in E + 5 or later. Its SC is
// granted in E + 10 or later by the same steps and answers in E + 12, and the
// LR of a second attempt therefore performs in E + 15 or later, where it must
// arm a guard. At most one failed loop can come before each success.
class crw_test_lrsc_write_stream extends crw_test_corner;
  localparam int ATTEMPTS    = 2;
  localparam int GIVE_UP     = 40;
  localparam int ROUNDS      = 12;
  localparam int LOAD_OFFSET = 32'h400;

  localparam int FROM_DMA    = 0;
  localparam int FROM_STORES = 1;
  localparam int FROM_SCS    = 2;
  localparam int FROM_MIXED  = 3;

  bit    stop;
  int    writers_running;
  int    loops[4];
  int    retried[4];
  int    worst[4];
  string source_name[4] = '{"DMA stream", "two-word stores", "failing SCs", "failing SCs and stores"};

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 200000;
  endfunction

  function crw_op atomic_op(bit [4:0] op, bit [31:0] addr);
    crw_op o = mk(op, addr, (op == CRW_OP_LR) ? 32'h0 : model.fresh_value(addr, 4));
    o.data_delay   = 0;
    o.commit_early = 1;
    return o;
  endfunction

  // ------------------------------------------------------------- DMA writes
  // kind 0: four bytes of one word, 1: four halfwords over both words,
  // 2: both words as two 32-bit beats, 3: one 32-bit beat, 4: one full beat
  virtual task automatic dma_burst(bit [31:0] granule);
    int        kind = $urandom_range(0, 4);
    bit [31:0] word = granule + 4 * $urandom_range(0, 1);
    bit [31:0] addr;
    int        len;
    int        size;
    bit [1:0]  burst;
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    case (kind)
      0:       begin addr = word + $urandom_range(0, 3);        len = 3; size = 0; burst = CRW_AXI_WRAP; end
      1:       begin addr = granule + 2 * $urandom_range(0, 3); len = 3; size = 1; burst = CRW_AXI_WRAP; end
      2:       begin addr = word;                               len = 1; size = 2; burst = CRW_AXI_WRAP; end
      3:       begin addr = word;                               len = 0; size = 2; burst = CRW_AXI_INCR; end
      default: begin addr = granule;                            len = 0; size = 3; burst = CRW_AXI_INCR; end
    endcase
    for (int n = 0; n <= len; n++) begin
      data.push_back(dma.fresh_beat(addr, len, size, burst, n));
      strb.push_back(8'hff);
    end
    dma.master.start_write(addr, len, size, burst, data, strb);
  endtask

  // The queue is kept deep enough for W to be valid in every cycle.
  task automatic dma_stream(bit [31:0] granule);
    writers_running++;
    while (!stop) begin
      while (dma.pending() < 6) dma_burst(granule);
      @(h[0].vif.cb);
    end
    writers_running--;
  endtask

  // Loads of another row in the granule's banks keep the DMA beats waiting.
  task automatic load_stream(int hart, bit [31:0] granule);
    writers_running++;
    while (!stop) begin
      while (h[hart].prog.size() < 2)
        h[hart].push(mk(CRW_OP_LW, granule + LOAD_OFFSET + 4 * $urandom_range(0, 1)));
      @(h[hart].vif.cb);
    end
    writers_running--;
  endtask

  // ------------------------------------------------------------- hart writes
  function void push_store(int hart, bit [4:0] op, bit [31:0] addr);
    crw_op o = mk(op, addr, model.fresh_value(addr, crw_size(op)));
    o.data_delay = 0;
    h[hart].push(o);
  endfunction

  // A misaligned SW or SH within the granule is one write of both words, and
  // an SW pair merges into one when the first is still unwritten at the
  // commit of the second.
  function void push_wide_store(int hart, bit [31:0] granule);
    case ($urandom_range(0, 2))
      0: push_store(hart, CRW_OP_SW, granule + $urandom_range(1, 3));
      1: push_store(hart, CRW_OP_SH, granule + 3);
      default: begin
        push_store(hart, CRW_OP_SW, granule);
        push_store(hart, CRW_OP_SW, granule + 4);
      end
    endcase
  endfunction

  // The hart takes no reservation in this test, so every SC fails.
  function void push_failing_sc(int hart, bit [31:0] granule);
    h[hart].push(atomic_op(CRW_OP_SC, granule + 4 * $urandom_range(0, 1)));
  endfunction

  task automatic hart_stream(int hart, bit [31:0] granule, int source);
    writers_running++;
    while (!stop) begin
      while (h[hart].prog.size() < 2) begin
        if (source == FROM_STORES || (source == FROM_MIXED && $urandom_range(0, 1))) push_wide_store(hart, granule);
        else push_failing_sc(hart, granule);
      end
      @(h[hart].vif.cb);
    end
    writers_running--;
  endtask

  // ------------------------------------------------------------- one loop
  task automatic lrsc_loop(int hart, bit [31:0] addr, int source, int round);
    int     attempts = 0;
    longint bound_missed = -1;
    crw_op  sc;
    do begin
      crw_op lr = atomic_op(CRW_OP_LR, addr);
      h[hart].exec(lr);
      repeat ($urandom_range(1, 4)) h[hart].push(nop());
      sc = atomic_op(CRW_OP_SC, addr);
      h[hart].exec(sc);
      attempts++;
      if (sc.rdata != 0 && attempts == ATTEMPTS) bound_missed = sc.t_rsp;
    end while (sc.rdata != 0 && attempts < GIVE_UP);

    loops[source]++;
    if (attempts > 1) retried[source]++;
    if (attempts > worst[source]) worst[source] = attempts;
    check_op($sformatf("LR/SC loop against %s not done within %0d attempts", source_name[source], ATTEMPTS),
             sc, attempts <= ATTEMPTS && sc.rdata == 0,
             $sformatf("SC success by attempt %0d", ATTEMPTS),
             $sformatf("round %0d: SC of attempt %0d failed in cycle %0d, %0d attempts, last SC %0d",
                       round, ATTEMPTS, bound_missed, attempts, sc.rdata));
  endtask

  // ------------------------------------------------------------- one phase
  task automatic phase(int source, int hart);
    bit [31:0] granule = CRW_TB_SHARED + 32'h100 + 8 * $urandom_range(0, 63);
    bit [31:0] addr    = granule + 4 * $urandom_range(0, 1);
    int        other   = 1 - hart;
    int        start   = retried[source];

    stop = 0;
    case (source)
      FROM_DMA: fork
        dma_stream(granule);
        load_stream(other, granule);
      join_none
      default: fork
        hart_stream(other, granule, source);
      join_none
    endcase
    env.cycles($urandom_range(8, 16));

    for (int round = 0; round < ROUNDS; round++) lrsc_loop(hart, addr, source, round);

    stop = 1;
    while (writers_running > 0) @(h[0].vif.cb);
    wait_quiet();
    crw_log::note($sformatf("%s, loop on hart %0d at 0x%08h: %0d loops, %0d needed a second attempt",
                            source_name[source], hart, addr, ROUNDS, retried[source] - start));
  endtask

  virtual task body();
    preload(0, CRW_TB_SHARED + 32'h100, 32'h700);
    wait_quiet();
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end

    for (int source = FROM_DMA; source <= FROM_MIXED; source++) begin
      int first = $urandom_range(0, 1);
      phase(source, first);
      phase(source, 1 - first);
    end
    for (int source = FROM_DMA; source <= FROM_MIXED; source++)
      crw_log::note($sformatf("%s: %0d loops, %0d needed a second attempt, worst %0d",
                              source_name[source], loops[source], retried[source], worst[source]));
  endtask
endclass

// ---------------------------------------------------------------- two harts looping on one granule
// Both harts run a constrained LR/SC loop on one granule, each on its own
// word, and the harts issue nothing else. An LR is presented a gap of cycles
// after the response of the SC before it and committed in the cycle after
// its acceptance. Its SC follows it at once and is committed in the cycle
// after the LR's response. The first phase is the loop that starved hart 1
// in release 1.3: a gap of 2 on both harts, both starting in one cycle, hart
// 0 on the lower word. The later phases draw the granule, the words, the
// first cycles and the gaps, fixed per hart or new for every loop. The DMA
// variant also writes the granule in every cycle it can.
//
// With the LR claim (interface specification, section 5.4) a hart fails SCs
// in a row only while the other hart holds the claim and in two loops after
// it. With P the longest time between two consecutive LRs of one hart, the
// other hart fails at most two SCs in a row plus the largest number of its
// own LRs that perform in any 2P consecutive cycles, so each hart's bound is
// known only at the end of a phase. The bound needs every LR to perform
// within 128 cycles of the one before. The gaps stay far below that, and a
// loop that still takes longer fails the test.
// The bound holds only while both harts loop, so the pairs of a phase are
// counted from the first LR of the later hart, and the hart that reaches the
// end of the phase first goes on looping, uncounted, until the other one
// has reached it too. Otherwise a claim left by the hart that stopped
// would keep the other from arming guards against the DMA writes. P and the
// LRs in 2P cycles are taken over every LR of the phase.
class crw_test_lrsc_two_harts extends crw_test_lrsc_write_stream;
  localparam int        FAILS_AFTER    = 2;
  localparam int        CLAIM_CYCLES   = 128;
  localparam int        FIRST_CYCLES   = 6000;
  localparam int        LATER_CYCLES   = 3000;
  localparam int        LATER_PHASES   = 2;
  localparam int        GAP_MIN        = 2;
  localparam int        GAP_MAX        = 40;
  localparam int        START_MAX      = 20;
  localparam int        DMA_LEAD       = 8;
  localparam bit [31:0] FIRST_GRANULE  = CRW_TB_SHARED + 32'h300;

  bit     with_dma;
  bit     finished[2];
  int     pairs[2];
  int     uncounted[2];
  int     successes[2];
  int     failed_run[2];
  int     longest_run[2];
  int     longest_loop[2];
  longint last_failure[2];
  longint performed[2][$];
  int     run_length[2][$];
  longint run_end[2][$];
  int     total_pairs[2];
  int     total_successes[2];
  int     total_longest_run[2];

  function new(crw_env env, bit with_dma);
    super.new(env);
    this.with_dma = with_dma;
  endfunction

  task automatic step();
    @(h[0].vif.cb);
    #0.5;
  endtask

  // ------------------------------------------------------------- DMA writes
  // Half of the bursts are full-width beats over the granule with all
  // strobes, one word's or a random set, the rest the narrow bursts of the
  // stream above.
  virtual task automatic dma_burst(bit [31:0] granule);
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    bit [7:0]  masks[3] = '{8'hff, 8'h0f, 8'hf0};
    int        kind     = $urandom_range(0, 7);
    if (kind < 4) begin
      super.dma_burst(granule);
      return;
    end
    data.push_back(dma.fresh_beat(granule, 0, 3, CRW_AXI_INCR, 0));
    strb.push_back((kind == 7) ? 8'($urandom_range(1, 254)) : masks[kind - 4]);
    dma.master.start_write(granule, 0, 3, CRW_AXI_INCR, data, strb);
  endtask

  // ------------------------------------------------------------- one pair
  function void close_run(int hart);
    if (failed_run[hart] == 0) return;
    run_length[hart].push_back(failed_run[hart]);
    run_end[hart].push_back(last_failure[hart]);
    if (failed_run[hart] > longest_run[hart]) longest_run[hart] = failed_run[hart];
    failed_run[hart] = 0;
  endfunction

  function void score(int hart, crw_op lr, crw_op sc);
    pairs[hart]++;
    if (sc.rdata == 0) begin
      successes[hart]++;
      close_run(hart);
    end else begin
      failed_run[hart]++;
      last_failure[hart] = sc.t_rsp;
    end
  endfunction

  // ------------------------------------------------------------- bound of a phase
  // Two plus the most LRs of the hart in any 2P cycles, P of the other hart
  function int run_bound(int hart, output longint p, output int most);
    int other = 1 - hart;
    p    = 0;
    most = 0;
    for (int i = 1; i < performed[other].size(); i++)
      if (performed[other][i] - performed[other][i - 1] > p) p = performed[other][i] - performed[other][i - 1];
    for (int i = 0, j = 0; i < performed[hart].size(); i++) begin
      while (j < i && performed[hart][i] - performed[hart][j] >= 2 * p) j++;
      if (i - j + 1 > most) most = i - j + 1;
    end
    return FAILS_AFTER + most;
  endfunction

  // ------------------------------------------------------------- one hart's loop
  // A negative gap draws a new gap for every loop.
  task automatic hart_loop(int hart, bit [31:0] addr, int gap, longint first, longint counted_from, longint last);
    longint present  = first;
    longint previous = -1;
    finished[hart] = 0;
    do begin
      crw_op lr = atomic_op(CRW_OP_LR, addr);
      crw_op sc;
      while (crw_log::now < present - 1) step();
      sc = atomic_op(CRW_OP_SC, addr);
      h[hart].push(lr);
      h[hart].push(sc);
      while (!sc.done) step();

      if (previous >= 0) begin
        longint distance = lr.t_rsp - previous;
        if (distance > longest_loop[hart]) longest_loop[hart] = distance;
        check_op("LR/SC loop longer than the LR claim", lr, distance < CLAIM_CYCLES,
                 $sformatf("LR within %0d cycles of the previous LR", CLAIM_CYCLES),
                 $sformatf("%0d cycles", distance));
      end
      previous = lr.t_rsp;
      performed[hart].push_back(lr.t_rsp - 2);
      if (present <= last && lr.t_issue >= counted_from) score(hart, lr, sc);
      else uncounted[hart]++;
      present = sc.t_rsp + ((gap < 0) ? $urandom_range(GAP_MIN, GAP_MAX) : gap);
      if (present > last) finished[hart] = 1;
    end while (!finished[0] || !finished[1]);
  endtask

  // ------------------------------------------------------------- one phase
  task automatic phase(int n, bit [31:0] granule, bit swap, int gap0, int gap1, int start0, int start1,
                       int length);
    bit [31:0] addr0 = granule + (swap ? 4 : 0);
    bit [31:0] addr1 = granule + (swap ? 0 : 4);
    int        later = (start0 > start1) ? start0 : start1;
    longint    begin_at;

    for (int k = 0; k < 2; k++) begin
      pairs[k]        = 0;
      uncounted[k]    = 0;
      successes[k]    = 0;
      failed_run[k]   = 0;
      longest_run[k]  = 0;
      longest_loop[k] = 0;
      performed[k].delete();
      run_length[k].delete();
      run_end[k].delete();
    end
    stop = 0;
    if (with_dma) begin
      fork
        dma_stream(granule);
      join_none
      env.cycles(DMA_LEAD);
    end
    step();
    begin_at = crw_log::now + 1;
    fork
      hart_loop(0, addr0, gap0, begin_at + start0, begin_at + later, begin_at + length - 1);
      hart_loop(1, addr1, gap1, begin_at + start1, begin_at + later, begin_at + length - 1);
    join
    stop = 1;
    while (writers_running > 0) @(h[0].vif.cb);
    wait_quiet();

    // counts and bounds
    for (int k = 0; k < 2; k++) begin
      bit [31:0] addr  = (k == 0) ? addr0 : addr1;
      int        gap   = (k == 0) ? gap0 : gap1;
      longint    p;
      int        most;
      int        bound;
      close_run(k);
      bound = run_bound(k, p, most);
      crw_log::note($sformatf({"phase %0d, hart %0d at 0x%08h, gap %s, first LR in cycle %0d: %0d loops, ",
                               "%0d successes, longest failure run %0d (bound %0d: 2 + %0d LRs in 2P, P = %0d), ",
                               "longest loop %0d cycles, %0d loops uncounted"},
                              n, k, addr, (gap < 0) ? "drawn per loop" : $sformatf("%0d", gap),
                              begin_at + ((k == 0) ? start0 : start1), pairs[k], successes[k], longest_run[k],
                              bound, most, p, longest_loop[k], uncounted[k]));
      foreach (run_length[k][r]) begin
        crw_log::checks++;
        if (run_length[k][r] > bound)
          crw_log::fail("SCs failing in a row while both harts loop on one granule", k, 0, "sc.w", addr,
                        $sformatf("at most %0d failed SCs in a row (2 + %0d LRs in %0d cycles)", bound, most, 2 * p),
                        $sformatf("%0d in a row, last answered in cycle %0d, phase %0d", run_length[k][r],
                                  run_end[k][r], n));
      end
      expect_true(successes[k] > 0, $sformatf("hart %0d ended a phase of the two-hart loop with no success", k), k,
                  addr, "1 or more successful SCs", $sformatf("0 in %0d loops, phase %0d", pairs[k], n));
      total_pairs[k]     += pairs[k];
      total_successes[k] += successes[k];
      if (longest_run[k] > total_longest_run[k]) total_longest_run[k] = longest_run[k];
    end
    if (with_dma) env.axi.wait_idle();

    // no claim is left for the next phase
    env.cycles(CLAIM_CYCLES + 2);
  endtask

  virtual task body();
    preload(0, CRW_TB_SHARED + 32'h100, 32'h700);
    wait_quiet();
    for (int k = 0; k < 2; k++) h[k].gap_pct = 0;

    phase(0, FIRST_GRANULE, 0, GAP_MIN, GAP_MIN, 0, 0, FIRST_CYCLES);
    for (int n = 1; n <= LATER_PHASES; n++) begin
      bit [31:0] granule = CRW_TB_SHARED + 32'h100 + 8 * $urandom_range(0, 223);
      bit        swap    = $urandom_range(0, 1);
      int        gap0    = (n == LATER_PHASES) ? -1 : $urandom_range(GAP_MIN, GAP_MAX);
      int        gap1    = (n == LATER_PHASES) ? -1 : $urandom_range(GAP_MIN, GAP_MAX);
      int        start0  = $urandom_range(0, START_MAX);
      int        start1  = $urandom_range(0, START_MAX);
      phase(n, granule, swap, gap0, gap1, start0, start1, LATER_CYCLES);
    end
    for (int k = 0; k < 2; k++)
      crw_log::note($sformatf("hart %0d over all phases: %0d loops, %0d successes, longest failure run %0d",
                              k, total_pairs[k], total_successes[k], total_longest_run[k]));
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_progress(string name, crw_env env);
  case (name)
    "lrsc_write_stream":  begin crw_test_lrsc_write_stream t = new(env); return t; end
    "lrsc_two_harts":     begin crw_test_lrsc_two_harts t = new(env, 0); return t; end
    "lrsc_two_harts_dma": begin crw_test_lrsc_two_harts t = new(env, 1); return t; end
    default: return null;
  endcase
endfunction
