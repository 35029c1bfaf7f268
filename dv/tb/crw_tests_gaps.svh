// ============================================================================
// crw_tests_gaps.svh : tests of single specification rules
// ============================================================================

// ---------------------------------------------------------------- port record and shared steps
class crw_test_gaps extends crw_test_corner;
  bit presented[2][longint];
  bit accepted[2][longint];
  int readers_running;

  function new(crw_env env);
    super.new(env);
  endfunction

  // Request handshakes of both harts, keyed by the edge count of the agents
  task automatic watch_ports();
    forever begin
      @(h[0].vif.cb);
      #0.5;
      for (int k = 0; k < 2; k++) begin
        if (h[k].vif.cb.rst_ni === 1'b1 && h[k].vif.cb.req_valid === 1'b1) begin
          presented[k][crw_log::now] = 1;
          if (h[k].vif.cb.req_ready === 1'b1) accepted[k][crw_log::now] = 1;
        end
      end
    end
  endtask

  function bit accepted_at(int hart, longint cycle);
    return accepted[hart].exists(cycle);
  endfunction

  function bit refused_at(int hart, longint cycle);
    return presented[hart].exists(cycle) && !accepted[hart].exists(cycle);
  endfunction

  // Empties the store buffer: a FENCE with W in its predecessor set is
  // accepted only once every older store has been performed.
  task automatic drain(int hart);
    h[hart].push(fence(4'b0001, 4'b0001));
    h[hart].wait_quiet();
  endtask

  task automatic hart_word(int hart, bit [31:0] addr, output bit [31:0] value);
    crw_op o = mk(CRW_OP_LW, addr);
    h[hart].exec(o);
    value = o.rdata;
  endtask

  task automatic check_word_everywhere(string what, bit [31:0] addr, bit [31:0] expected);
    for (int k = 0; k < 2; k++) begin
      crw_op o = mk(CRW_OP_LW, addr);
      h[k].exec(o);
      check_value(what, k, o, expected, o.rdata);
    end
    dma_check_word(what, addr, expected);
  endtask

  // A reader may still be inside its last access when a phase ends, so the
  // next phase starts only once every reader has returned.
  task automatic wait_readers();
    while (readers_running > 0) @(h[0].vif.cb);
  endtask

  task automatic wait_edge(longint cycle);
    while (crw_log::now < cycle) @(h[0].vif.cb);
  endtask

  // Edge of a DMA burst's B in the agents' count. The master counts the
  // same edges from its own start, so its count is moved by the offset
  // between the two, taken once both have stepped.
  task automatic wait_burst_edge(crw_axi_burst b, output longint cycle);
    while (!b.done) @(h[0].vif.cb);
    #0.5;
    cycle = b.done_cycle + (crw_log::now - dma.master.cycle);
  endtask
endclass

// ---------------------------------------------------------------- split store order
// Hart 0 writes rising round numbers into both halves of a store over a
// 64-bit boundary, while the bank of the lower half, and in the last two
// phases the bank of the upper half, is kept busy. Hart 1 loads one half
// and then the other in back-to-back cycles, and DMA reads them in turn.
// A hart load reads its bank two cycles before its response, so the order
// of the two responses is the order of the reads. The lower write is
// performed first, so a reader that reads the upper half first must then
// find the lower half at least as new. A reader that reads the lower half first must find the upper
// half no more than one round older, because each round's lower write
// follows the previous round's upper write. Exactly one round older there
// would show a reader between the two writes of one store, and the count
// of such reads is reported. In the guard rounds hart 1 holds an LR guard
// on the granule of one half, so that half is held until hart 1's SC or
// the end of the guard, two cycles before the SC's response or in L + 62
// for an LR answered in L. The upper half is offered only after the lower
// half has been granted, so with the lower half held it must stay old for
// every read granted up to two cycles after the guard ends.
class crw_test_split_store_order extends crw_test_gaps;
  localparam bit [31:0] BASE = CRW_TB_SHARED + 32'h600;

  bit stop;
  int observed[3];
  int between;

  function new(crw_env env);
    super.new(env);
  endfunction

  function void judge(int who, int tag, bit [31:0] addr, bit upper_first, int upper, int lower);
    observed[who]++;
    crw_log::checks++;
    if (upper_first && upper > lower)
      crw_log::fail("upper half of a split store seen before the lower half", who, tag, "split-store", addr,
                    $sformatf("lower round >= %0d", upper), $sformatf("lower round %0d", lower));
    if (!upper_first && upper < lower - 1)
      crw_log::fail("older split store's upper half seen after a younger lower half", who, tag, "split-store", addr,
                    $sformatf("upper round >= %0d", lower - 1), $sformatf("upper round %0d", upper));
    if (!upper_first && upper == lower - 1) between++;
  endfunction

  task automatic hart_reader(bit [31:0] low, bit [31:0] high);
    int n = 0;
    readers_running++;
    while (!stop) begin
      bit    upper_first = n % 2;
      crw_op up = mk(CRW_OP_LBU, high);
      crw_op lo = mk(CRW_OP_LBU, low);
      h[1].push(upper_first ? up : lo);
      h[1].push(upper_first ? lo : up);
      h[1].wait_done(up);
      h[1].wait_done(lo);
      if (!up.killed && !lo.killed) judge(1, lo.tag, low, up.t_rsp < lo.t_rsp, up.rdata, lo.rdata);
      n++;
    end
    readers_running--;
  endtask

  task automatic dma_reader(bit [31:0] low, bit [31:0] high);
    int n = 0;
    readers_running++;
    while (!stop) begin
      logic [31:0] up;
      logic [31:0] lo;
      bit          ok_up;
      bit          ok_lo;
      bit          upper_first = n % 2;
      if (upper_first) begin
        dma_read_word(high, up, ok_up);
        dma_read_word(low, lo, ok_lo);
      end else begin
        dma_read_word(low, lo, ok_lo);
        dma_read_word(high, up, ok_up);
      end
      if (ok_up && ok_lo) judge(CRW_DMA, 0, low, upper_first, up[8 * high[1:0] +: 8], lo[8 * low[1:0] +: 8]);
      n++;
    end
    readers_running--;
  endtask

  task automatic hart_noise(int bank);
    while (!stop) begin
      if (h[1].prog.size() < 2) h[1].push(mk(CRW_OP_LW, CRW_TB_PRIV1 + 32 * $urandom_range(0, 63) + 4 * bank));
      @(h[1].vif.cb);
    end
  endtask

  task automatic dma_noise(int bank);
    while (!stop) begin
      if (dma.pending() < 8) dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
      @(h[0].vif.cb);
    end
  endtask

  // readers: 1 hart 1 with DMA at a busy bank, 2 DMA with hart 1 at a busy
  // bank, 3 both. Every byte of round r holds r, and the first byte of each
  // half is read.
  task automatic phase(int readers, bit [4:0] op, bit [31:0] addr, int rounds, bit busy_upper = 0);
    bit [31:0] low   = addr;
    bit [31:0] high  = {addr[31:3] + 29'd1, 3'b000};
    int        bank  = busy_upper ? high[4:2] : low[4:2];
    int        earlier[3];
    int        between_before = between;
    earlier = observed;
    stop   = 0;
    fork
      if (readers & 1) hart_reader(low, high);
      if (readers & 2) dma_reader(low, high);
      if (readers == 1) dma_noise(bank);
      if (readers == 2) hart_noise(bank);
    join_none
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    for (int r = 1; r <= rounds; r++) begin
      crw_op s = mk(op, addr, {4{8'(r)}});
      s.data_delay   = 0;
      s.commit_delay = 0;
      h[0].push(s);
      if ($urandom_range(0, 3) == 0) for (int n = $urandom_range(1, 6); n > 0; n--) h[0].push(nop());
    end
    h[0].wait_quiet();
    env.cycles(20);
    stop = 1;
    wait_readers();
    wait_quiet();
    env.axi.wait_idle();
    for (int who = 1; who <= 2; who++)
      if (readers & who) expect_true(observed[who == 1 ? 1 : CRW_DMA] > earlier[who == 1 ? 1 : CRW_DMA],
                                     "split store never observed", who == 1 ? 1 : CRW_DMA, addr);
    crw_log::note($sformatf("%s at 0x%08h, readers %0d: %0d hart 1 and %0d DMA observations, %0d between two writes",
                            crw_op_name(op), addr, readers, observed[1] - earlier[1], observed[CRW_DMA] - earlier[CRW_DMA],
                            between - between_before));
  endtask

  task automatic guard_round(int n, bit hold_lower, bit by_sc);
    bit [31:0]    low      = BASE + 32'h100 + 16 * n + 6;
    bit [31:0]    high     = BASE + 32'h100 + 16 * n + 8;
    bit [31:0]    guarded  = hold_lower ? low - 6 : high + 4;
    bit [31:0]    free     = hold_lower ? high : low;
    bit [31:0]    old_word;
    bit [7:0]     old_free;
    crw_op        lr       = mk(CRW_OP_LR, guarded);
    crw_op        st       = mk(CRW_OP_SW, low, {8'h5a, 8'ha5, 8'(n + 1), 8'(n + 129)});
    crw_op        polls[$];
    crw_axi_burst reads[$];
    longint       guard_end;
    longint       ends;
    int           checked  = 0;
    int           seen_new = 0;
    bit [7:0]     new_free = hold_lower ? st.sdata[23:16] : st.sdata[7:0];

    hart_word(1, {free[31:2], 2'b00}, old_word);
    old_free = old_word[8 * free[1:0] +: 8];
    h[1].exec(lr);
    st.data_delay   = 0;
    st.commit_delay = 0;
    h[0].push(st);
    h[0].wait_done(st);

    // hart 1 and DMA read the free half while the other is held, and the
    // SC comes well inside the guard's 64 cycles
    guard_end = lr.t_rsp + 62;
    for (int i = 0; crw_log::now < lr.t_rsp + (by_sc ? 30 : 70); i++) begin
      crw_op l = mk(CRW_OP_LBU, free);
      polls.push_back(l);
      h[1].exec(l);
      if (i % 3 == 0) begin
        dma.master.start_read({free[31:3], 3'b000}, 0, 3, CRW_AXI_INCR);
        reads.push_back(dma.master.last_burst);
      end
      env.cycles(1);
    end

    // polls queued behind the SC read the free half in the cycles around
    // the end of the guard
    if (by_sc) begin
      crw_op sc = mk(CRW_OP_SC, guarded, $urandom());
      crw_op l;
      sc.data_delay = 0;
      h[1].push(sc);
      for (int i = 0; i < 10; i++) begin
        l = mk(CRW_OP_LBU, free);
        polls.push_back(l);
        h[1].push(l);
      end
      h[1].wait_done(l);
      check_value("SC with the guard holding a split store half", 1, sc, 0, sc.rdata);
      guard_end = sc.t_rsp - 2;
    end
    ends = guard_end + 2;
    env.axi.wait_idle();
    wait_quiet();

    foreach (polls[i]) begin
      bit is_new = polls[i].rdata[7:0] == new_free && new_free != old_free;
      if (polls[i].t_rsp - 2 > ends) continue;
      checked++;
      seen_new += is_new;
      if (hold_lower)
        check_value("upper half of a split store written while the lower half was held", 1, polls[i],
                    32'(old_free), polls[i].rdata);
    end
    foreach (reads[i]) begin
      longint      done_at;
      logic [31:0] value;
      wait_burst_edge(reads[i], done_at);
      value = reads[i].data.size() > 0 ? reads[i].data[0][32 * free[2] +: 32] : 'x;
      if (done_at > ends || reads[i].aborted) continue;
      checked++;
      if (hold_lower) begin
        crw_log::checks++;
        if (value[8 * free[1:0] +: 8] !== old_free)
          crw_log::fail("upper half of a split store written while the lower half was held", CRW_DMA,
                        reads[i].id, "axi-read", free, $sformatf("0x%02h", old_free),
                        $sformatf("0x%02h", value[8 * free[1:0] +: 8]));
      end
    end
    expect_true(checked > 4, "too few reads while a split store half was held", 0, free, "over 4",
                $sformatf("%0d", checked));
    if (!hold_lower) between += seen_new;
    crw_log::note($sformatf("guard round %0d: %s half held until %s, %0d reads of the free half, %0d of them new",
                            n, hold_lower ? "lower" : "upper", by_sc ? "the SC" : "the guard ran out", checked,
                            seen_new));
  endtask

  virtual task body();
    for (int a = 0; a < 128; a += 4) h[0].push(mk(CRW_OP_SW, BASE + a, 0));
    for (int a = 32'h100; a < 32'h200; a += 4) h[0].push(mk(CRW_OP_SW, BASE + a, $urandom()));
    preload(1, CRW_TB_PRIV1, 32'h800);
    drain(0);
    phase(1, CRW_OP_SW, BASE + 6, 250);
    phase(2, CRW_OP_SW, BASE + 16 + 5, 150);
    phase(3, CRW_OP_SW, BASE + 32 + 7, 150);
    phase(1, CRW_OP_SH, BASE + 48 + 7, 200);
    phase(3, CRW_OP_SH, BASE + 64 + 7, 150);
    phase(1, CRW_OP_SW, BASE + 80 + 6, 200, 1);
    phase(2, CRW_OP_SW, BASE + 96 + 7, 150, 1);
    for (int n = 0; n < 12; n++) guard_round(n, n % 2 == 0, n % 4 < 2);
  endtask
endclass

// ---------------------------------------------------------------- merged stores as one event
// Hart 0 writes runs of byte and halfword stores into one word, committed
// back to back so that they can merge, while the bank is kept busy. Hart 1
// and DMA poll the word. Every value a reader sees must be the word after
// some prefix of hart 0's stores in program order, and no later than the
// prefix it saw before.
class crw_test_merged_store_event extends crw_test_gaps;
  localparam bit [31:0] BASE = CRW_TB_SHARED + 32'h900;

  bit        stop;
  bit [31:0] states[2][$];
  bit        run_end[2][$];
  int        inside_run;
  int        seen_index[3][2];
  int        observations[3];

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] apply(bit [31:0] word, bit [4:0] op, bit [1:0] offset, bit [31:0] value);
    for (int i = 0; i < crw_size(op); i++) word[8 * (offset + i) +: 8] = value[8 * i +: 8];
    return word;
  endfunction

  function void judge(int who, int half, int tag, logic [31:0] value);
    int found = -1;
    observations[who]++;
    for (int i = seen_index[who][half]; i < states[half].size() && found < 0; i++)
      if (states[half][i] === value) found = i;
    crw_log::checks++;
    if (found < 0) begin
      string list = "";
      for (int i = seen_index[who][half]; i < states[half].size() && i < seen_index[who][half] + 4; i++)
        list = {list, (list == "") ? "" : "|", $sformatf("0x%08h", states[half][i])};
      crw_log::fail("word seen between the stores of a run", who, tag, "lw", BASE + 4 * half,
                    {"a program-order prefix: ", list, "..."}, $sformatf("0x%08h", value));
    end else begin
      seen_index[who][half] = found;
      if (!run_end[half][found]) inside_run++;
    end
  endfunction

  task automatic hart_reader(int halves);
    int n = 0;
    readers_running++;
    while (!stop) begin
      int    half = (halves == 2) ? n % 2 : 0;
      crw_op o    = mk(CRW_OP_LW, BASE + 4 * half);
      h[1].exec(o);
      if (!o.killed) judge(1, half, o.tag, o.rdata);
      n++;
    end
    readers_running--;
  endtask

  task automatic dma_reader(int halves);
    readers_running++;
    while (!stop) begin
      crw_axi_burst b;
      dma.master.start_read(BASE, 0, 3, CRW_AXI_INCR);
      b = dma.master.last_burst;
      dma.master.wait_burst(b);
      if (!b.aborted && b.rresp.size() > 0 && b.rresp[0] == CRW_AXI_OKAY)
        for (int half = 0; half < halves; half++) judge(CRW_DMA, half, b.id, b.data[0][32 * half +: 32]);
    end
    readers_running--;
  endtask

  task automatic dma_noise();
    while (!stop) begin
      if (dma.pending() < 3) dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 63) + (BASE & 32'h1c), $urandom());
      @(h[0].vif.cb);
    end
  endtask

  task automatic phase(int halves, int runs);
    bit [4:0] ops[3] = '{CRW_OP_SB, CRW_OP_SH, CRW_OP_SW};
    for (int half = 0; half < 2; half++) begin
      bit [31:0] value;
      h[0].wait_quiet();
      drain(0);
      hart_word(0, BASE + 4 * half, value);
      states[half].delete();
      states[half].push_back(value);
      run_end[half].delete();
      run_end[half].push_back(1);
    end
    for (int k = 0; k < 3; k++)
      for (int half = 0; half < 2; half++) seen_index[k][half] = 0;
    stop = 0;
    fork
      hart_reader(halves);
      dma_reader(halves);
      dma_noise();
    join_none
    h[0].gap_pct = 0;
    for (int run = 0; run < runs; run++) begin
      int length = $urandom_range(2, 5);
      for (int i = 0; i < length; i++) begin
        bit [4:0]  op     = ops[$urandom_range(0, 1)];
        int        half   = (halves == 2) ? $urandom_range(0, 1) : 0;
        bit [1:0]  offset = (op == CRW_OP_SH) ? 2 * $urandom_range(0, 1) : $urandom_range(0, 3);
        crw_op     s      = mk(op, BASE + 4 * half + offset, $urandom());
        s.data_delay   = 0;
        s.commit_delay = 0;
        states[half].push_back(apply(states[half][$], op, offset, s.sdata));
        run_end[half].push_back(0);
        h[0].push(s);
      end
      for (int half = 0; half < 2; half++) run_end[half][run_end[half].size() - 1] = 1;
      for (int n = $urandom_range(0, 8); n > 0; n--) h[0].push(nop());
    end
    h[0].wait_quiet();
    env.cycles(30);
    stop = 1;
    wait_readers();
    wait_quiet();
    env.axi.wait_idle();
  endtask

  virtual task body();
    int first_count;
    h[0].push(mk(CRW_OP_SW, BASE, $urandom()));
    h[0].push(mk(CRW_OP_SW, BASE + 4, $urandom()));
    h[1].gap_pct = 0;
    phase(1, 150);
    first_count = observations[1] + observations[CRW_DMA];
    phase(2, 150);
    expect_true(observations[1] > 100 && observations[CRW_DMA] > 20, "too few observations of the word", 0, BASE,
                "over 100 hart and 20 DMA", $sformatf("%0d and %0d", observations[1], observations[CRW_DMA]));
    crw_log::note($sformatf("%0d hart 1 and %0d DMA observations, %0d in the two-word phase, %0d inside a run",
                            observations[1], observations[CRW_DMA], observations[1] + observations[CRW_DMA] - first_count,
                            inside_run));
  endtask
endclass

// ---------------------------------------------------------------- full load queue
// A store with late data is followed by eight loads of its bytes, which
// wait for the data, and then a ninth load elsewhere or a store. The eight
// must all be accepted, the ninth load only after the cycle in which the
// first of them answered, and the store at once. Every load of the test is
// checked against the queue depth. An entry is free from the cycle after
// its response, so at a load's acceptance at most seven others may have
// been accepted and not answered before that cycle. In further rounds one
// of the eight answers while the others still wait, and the ninth must be
// accepted in the cycle after that response.
class crw_test_ldq_full extends crw_test_gaps;
  crw_op loads[$];

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n);
    bit [31:0] base  = CRW_TB_PRIV0 + 64 * n;
    bit [4:0]  lops[5] = '{CRW_OP_LB, CRW_OP_LH, CRW_OP_LW, CRW_OP_LBU, CRW_OP_LHU};
    crw_op     st    = mk(CRW_OP_SW, base, $urandom());
    crw_op     wait8[$];
    crw_op     ninth;
    crw_op     other;
    longint    first_rsp = CRW_NEVER;

    st.data_delay = 30 + $urandom_range(0, 10);
    h[0].push(st);
    for (int i = 0; i < 8; i++) begin
      bit [4:0] op = lops[$urandom_range(0, 4)];
      crw_op    l  = mk(op, base + (i % 4) - ((i % 4) % crw_size(op)));
      wait8.push_back(l);
      loads.push_back(l);
      h[0].push(l);
    end
    if (n % 2) begin
      other = mk(CRW_OP_SW, base + 32'h800 + 4 * (n % 8), $urandom());
      other.data_delay = 0;
      h[0].push(other);
    end
    ninth = mk(CRW_OP_LW, base + 32 + 4 * (n % 8));
    loads.push_back(ninth);
    h[0].push(ninth);
    h[0].wait_quiet();

    foreach (wait8[i]) begin
      check_op("load not accepted with a free load-queue entry", wait8[i], wait8[i].t_issue < st.t_data,
               $sformatf("accepted before the store data at %0d", st.t_data), $sformatf("cycle %0d", wait8[i].t_issue));
      if (wait8[i].t_rsp < first_rsp) first_rsp = wait8[i].t_rsp;
    end
    check_op("ninth load accepted with eight loads in the queue", ninth, ninth.t_issue > first_rsp,
             $sformatf("after cycle %0d", first_rsp), $sformatf("cycle %0d", ninth.t_issue));
    if (other != null)
      check_op("store refused while the load queue is full", other, other.t_issue < st.t_data,
               $sformatf("before cycle %0d", st.t_data), $sformatf("cycle %0d", other.t_issue));
    crw_log::note($sformatf("round %0d: ninth load presented from cycle %0d, accepted in %0d, first of the eight answered in %0d",
                            n, wait8[7].t_issue + (other != null ? 2 : 1), ninth.t_issue, first_rsp));
  endtask

  // One load waits for early store data and seven for late data. The first
  // answers while the seven still wait, so nothing else takes the slot and
  // the ninth load must be accepted in the cycle after that response.
  task automatic free_round(int n);
    bit [31:0] base  = CRW_TB_PRIV0 + 32'h400 + 64 * n;
    crw_op     late  = mk(CRW_OP_SW, base, $urandom());
    crw_op     early = mk(CRW_OP_SW, base + 8, $urandom());
    crw_op     first = mk(CRW_OP_LW, base + 8);
    crw_op     ninth = mk(CRW_OP_LW, base + 32 + 4 * (n % 8));
    late.data_delay  = 40;
    early.data_delay = 12;
    h[0].push(late);
    h[0].push(early);
    h[0].push(first);
    loads.push_back(first);
    for (int i = 0; i < 7; i++) begin
      crw_op l = mk(CRW_OP_LW, base);
      loads.push_back(l);
      h[0].push(l);
    end
    loads.push_back(ninth);
    h[0].push(ninth);
    h[0].wait_quiet();
    check_op("load-queue entry not free in the cycle after its response", ninth, ninth.t_issue == first.t_rsp + 1,
             $sformatf("cycle %0d", first.t_rsp + 1), $sformatf("cycle %0d", ninth.t_issue));
    check_op("first load answered after the late store data", first, first.t_rsp < late.t_data,
             $sformatf("before cycle %0d", late.t_data), $sformatf("cycle %0d", first.t_rsp));
  endtask

  virtual task body();
    int most = 0;
    preload(0, CRW_TB_PRIV0, 32'h1000);
    drain(0);
    h[0].gap_pct = 0;
    for (int n = 0; n < 16; n++) round(n);
    for (int n = 0; n < 8; n++) free_round(n);

    // random loads behind late store data
    h[0].gap_pct        = 10;
    h[0].max_data_delay = 20;
    h[0].same_cycle_pct = 10;
    for (int i = 0; i < 600; i++) begin
      bit [31:0] a = CRW_TB_PRIV0 + 4 * $urandom_range(0, 63);
      crw_op     o = ($urandom_range(0, 4) == 0) ? mk(CRW_OP_SW, a, $urandom()) : mk(CRW_OP_LW, a);
      if (crw_is_load(o.op)) loads.push_back(o);
      h[0].push(o);
    end
    h[0].wait_quiet();

    foreach (loads[i]) begin
      int busy = 0;
      if (loads[i].killed) continue;
      foreach (loads[j])
        if (j != i && !loads[j].killed && loads[j].t_issue < loads[i].t_issue && loads[j].t_rsp >= loads[i].t_issue) busy++;
      if (busy + 1 > most) most = busy + 1;
      check_op("load accepted with the load queue full", loads[i], busy < 8, "at most 7 other loads unanswered",
               $sformatf("%0d", busy));
    end
    expect_true(most == 8, "load queue never full", 0, 0, "8 loads unanswered at once", $sformatf("%0d", most));
    crw_log::note($sformatf("%0d loads, at most %0d unanswered at once", loads.size(), most));
  endtask
endclass

// ---------------------------------------------------------------- store over a 64-bit boundary needs two slots
// Six or seven stores are held uncommitted in the store buffer, then a
// probe store follows. A store over a 64-bit boundary needs two free slots,
// so with seven held it must wait until the first held store is committed.
// With six held, and for a store inside one 64-bit word with seven held,
// it must be accepted before that commit.
class crw_test_split_store_slots extends crw_test_gaps;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, int held, bit [4:0] op, bit [31:0] offset);
    bit [31:0] base = CRW_TB_PRIV0 + 32'h400 * (n % 2) + 32'h80;
    bit        split;
    crw_op     hold[$];
    crw_op     probe;
    for (int i = 0; i < held; i++) begin
      crw_op s = mk(CRW_OP_SW, base + 8 * i, $urandom());
      s.data_delay   = 0;
      s.commit_delay = 40;
      hold.push_back(s);
      h[0].push(s);
    end
    probe = mk(op, base + 32'h100 + offset, $urandom());
    probe.data_delay   = 0;
    probe.commit_delay = 0;
    h[0].push(probe);
    h[0].wait_quiet();
    split = (offset[2:0] + crw_size(op)) > 8;
    if (split && held == 7)
      check_op("store over a 64-bit boundary accepted with one free slot", probe, probe.t_issue > hold[0].t_commit,
               $sformatf("after cycle %0d", hold[0].t_commit), $sformatf("cycle %0d", probe.t_issue));
    else
      check_op("store refused with enough free slots", probe, probe.t_issue < hold[0].t_commit,
               $sformatf("before cycle %0d", hold[0].t_commit), $sformatf("cycle %0d", probe.t_issue));
    crw_log::note($sformatf("%0d held, %s at offset %0d: accepted %0d cycles after the last held store, first commit after %0d",
                            held, crw_op_name(op), offset, probe.t_issue - hold[held - 1].t_issue,
                            hold[0].t_commit - hold[held - 1].t_issue));
    drain(0);
  endtask

  virtual task body();
    bit [4:0]  ops[6]     = '{CRW_OP_SW, CRW_OP_SW, CRW_OP_SW, CRW_OP_SH, CRW_OP_SW, CRW_OP_SB};
    bit [31:0] offsets[6] = '{5, 6, 7, 7, 4, 7};
    preload(0, CRW_TB_PRIV0, 32'h800);
    h[0].gap_pct = 0;
    drain(0);
    for (int n = 0; n < 24; n++) round(n, 6 + n % 2, ops[(n / 2) % 6], offsets[(n / 2) % 6]);
  endtask
endclass

// ---------------------------------------------------------------- issue slot taken by a replay or atomic
// Hart 0 presents a request in every cycle it can. A load that loses its
// bank keeps the issue slot until granted, so nothing else of hart 0 is
// accepted between its acceptance and two cycles before its response. A
// load that waited for store data given in cycle d replays in d + 2 and is
// answered in d + 4, and only d + 2 is refused. A committed LR, SC or AMO at
// a free bank takes the slot from its first offer, the cycle after its
// commit, up to its grant, for an AMO its write grant two cycles after its
// fill, and is answered two cycles after that grant. Every presented cycle
// between its commit and its response is refused inside that span and
// accepted outside it.
class crw_test_slot_busy extends crw_test_gaps;
  localparam int BANK = 3;

  bit stop;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic bank_noise();
    while (!stop) begin
      if (h[1].prog.size() < 2) h[1].push(mk(CRW_OP_LW, CRW_TB_PRIV1 + 32 * $urandom_range(0, 63) + 4 * BANK));
      if (dma.pending() < 4) dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 63) + 4 * BANK, $urandom());
      @(h[0].vif.cb);
    end
  endtask

  task automatic lost_bank();
    crw_op loads[$];
    int    held = 0;
    int    seen = 0;
    stop = 0;
    fork bank_noise(); join_none
    for (int i = 0; i < 600; i++) begin
      bit [31:0] a = CRW_TB_PRIV0 + 32 * $urandom_range(0, 63) + 4 * (($urandom_range(0, 1) == 0) ? BANK : $urandom_range(0, 7));
      crw_op     o;
      if ($urandom_range(0, 9) == 0) a = a + $urandom_range(1, 3);
      o = mk(CRW_OP_LW, a);
      loads.push_back(o);
      h[0].push(o);
    end
    h[0].wait_quiet();
    stop = 1;
    wait_quiet();
    env.axi.wait_idle();
    foreach (loads[i]) begin
      crw_op o = loads[i];
      if (o.t_rsp - o.t_issue <= 2) continue;
      held++;
      for (longint e = o.t_issue + 1; e <= o.t_rsp - 2; e++) begin
        if (refused_at(0, e)) seen++;
        check_op("request accepted while a load waits for its bank", o, !accepted_at(0, e),
                 $sformatf("nothing accepted in cycles %0d to %0d", o.t_issue + 1, o.t_rsp - 2),
                 $sformatf("accepted in cycle %0d", e));
      end
    end
    expect_true(held > 20 && seen > 20, "too few loads held at the bank", 0, 0, "over 20 with refused requests",
                $sformatf("%0d held, %0d refused cycles", held, seen));
    crw_log::note($sformatf("%0d loads waited for the bank, %0d refused request cycles", held, seen));
  endtask

  // A request presented in the window must be refused in the slot cycles
  // first to last and accepted in every other cycle.
  function void judge_slot(string what, crw_op o, longint from, longint to, longint first, longint last);
    for (longint e = from; e <= to; e++) begin
      bit taken = e >= first && e <= last;
      if (!presented[0].exists(e)) continue;
      check_op(taken ? {"request accepted while ", what, " takes the issue slot"}
                     : {"request refused outside the slot cycles of ", what}, o,
               accepted_at(0, e) != taken,
               $sformatf("slot taken in cycles %0d to %0d only", first, last),
               $sformatf("%s in cycle %0d", taken ? "accepted" : "refused", e));
    end
  endfunction

  task automatic replays();
    int checked = 0;
    for (int n = 0; n < 40; n++) begin
      bit [31:0] base = CRW_TB_PRIV0 + 32'h800 + 32 * n;
      crw_op     st   = mk(CRW_OP_SW, base, $urandom());
      crw_op     ld   = mk(CRW_OP_LH, base + 2 * (n % 2));
      longint    replay;
      st.data_delay = $urandom_range(3, 10);
      h[0].push(st);
      h[0].push(ld);

      // filler loads stay off bank 0, which the store and the load share
      for (int i = 0; i < 24; i++) h[0].push(mk(CRW_OP_LW, CRW_TB_PRIV0 + 32 * $urandom_range(0, 31) + 4 * (1 + i % 7)));
      h[0].wait_quiet();

      replay = st.t_data + 2;
      check_op("load did not wait for the store data", ld, ld.t_issue < st.t_data,
               $sformatf("accepted before cycle %0d", st.t_data), $sformatf("cycle %0d", ld.t_issue));
      check_op("replayed load not granted in its replay cycle", ld, ld.t_rsp == replay + 2,
               $sformatf("response in cycle %0d", replay + 2), $sformatf("cycle %0d", ld.t_rsp));
      if (presented[0].exists(replay)) checked++;
      judge_slot("a replayed load", ld, ld.t_issue + 1, ld.t_rsp - 1, replay, replay);
    end
    expect_true(checked > 20, "too few replays with a request presented", 0, 0, "over 20", $sformatf("%0d", checked));
    crw_log::note($sformatf("%0d replays met a presented request", checked));
  endtask

  // A committed atomic with nothing older left to write is first offered in
  // the cycle after its commit and keeps the slot up to its grant, for an
  // AMO its write grant. At a free bank an LR or SC is granted at once, and
  // an AMO has its fill granted at once and its write two cycles later.
  function void judge_atomic(crw_op o, ref int shown);
    longint first = o.t_commit + 1;
    longint rsp   = first + (crw_is_amo(o.op) ? 4 : 2);
    check_op("atomic at a free bank not granted in its first offer", o, o.t_rsp == rsp,
             $sformatf("response in cycle %0d", rsp), $sformatf("cycle %0d", o.t_rsp));
    if (presented[0].exists(first)) shown++;
    judge_slot("an atomic", o, o.t_commit, o.t_rsp - 1, first, o.t_rsp - 2);
  endfunction

  // Single atomics, then AMO pairs whose second is committed within six
  // cycles of the first one's write grant. No spacing between the AMOs of
  // a hart applies, so the second is offered in the cycle after its commit.
  task automatic atomics();
    bit [4:0] kinds[4] = '{CRW_OP_AMOADD, CRW_OP_LR, CRW_OP_SC, CRW_OP_AMOSWAP};
    int       shown = 0;
    int       close = 0;
    for (int n = 0; n < 40; n++) begin
      bit [31:0] a = CRW_TB_PRIV0 + 32'hc00 + 32 * (n / 4) + 4 * 5;
      crw_op     o = mk(kinds[n % 4], a, $urandom());
      o.data_delay = 0;
      h[0].push(o);
      for (int i = 0; i < 30; i++) h[0].push(mk(CRW_OP_LW, CRW_TB_PRIV0 + 32 * $urandom_range(0, 31) + 4 * (i % 4)));
      h[0].wait_quiet();
      judge_atomic(o, shown);
    end

    for (int n = 0; n < 20; n++) begin
      bit [31:0] a      = CRW_TB_PRIV0 + 32'hd00 + 32 * n;
      crw_op     first  = mk(CRW_OP_AMOADD, a + 4 * 5, $urandom());
      crw_op     second = mk((n % 2) ? CRW_OP_AMOSWAP : CRW_OP_AMOXOR, a + 4 * 6, $urandom());
      first.data_delay  = 0;
      second.data_delay = 0;
      h[0].push(first);
      h[0].push(second);
      for (int i = 0; i < 30; i++) h[0].push(mk(CRW_OP_LW, CRW_TB_PRIV0 + 32 * $urandom_range(0, 31) + 4 * (i % 4)));
      h[0].wait_quiet();
      judge_atomic(first, shown);
      judge_atomic(second, shown);
      if (second.t_commit + 1 < first.t_rsp - 2 + 6) close++;
    end
    expect_true(shown == 80, "request not presented in the first slot cycle of an atomic", 0, 0, "80 atomics",
                $sformatf("%0d", shown));
    expect_true(close > 10, "too few AMOs committed within six cycles of the previous AMO's write grant", 0, 0,
                "over 10", $sformatf("%0d", close));
    crw_log::note($sformatf("%0d atomics met a request in their first slot cycle, %0d AMOs offered within six cycles of the previous one's write grant",
                            shown, close));
  endtask

  virtual task body();
    preload(0, CRW_TB_PRIV0, 32'h1000);
    preload(1, CRW_TB_PRIV1, 32'h800);
    drain(0);
    fork watch_ports(); join_none
    h[0].gap_pct          = 0;
    h[0].commit_delay_max = 0;
    lost_bank();
    replays();
    atomics();
  endtask
endclass

// ---------------------------------------------------------------- PMP value in the next cycle
// The hart is quiet when it writes a PMP CSR, and presents an access in the
// very next cycle. That access must be checked against the new value. The
// access before the write, checked against the old value, shows that each
// write changes the outcome.
class crw_test_pmp_next_cycle extends crw_test_gaps;
  localparam bit [31:0] REGION_A = CRW_TB_PMP;
  localparam bit [31:0] REGION_B = CRW_TB_PMP + 32'h400;
  localparam bit [31:0] REGION_L = CRW_TB_PMP + 32'h800;

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] napot(bit [31:0] base, int bytes);
    return (base >> 2) | ((bytes >> 3) - 1);
  endfunction

  // Drives the CSR write in the cycle before the agent presents o, and
  // updates the PMP model at the edge that accepts the write, before o is
  // accepted.
  task automatic write_then(int hart, bit [11:0] addr, bit [31:0] wdata, crw_op o);
    virtual crw_hart_if vif = h[hart].vif;
    bit [31:0] old;
    bit        exp_fault;
    bit [3:0]  exp_cause;
    longint    cycle;
    h[hart].wait_quiet();
    @(vif.cb);
    #1.5;
    vif.csr_req_valid = 1'b1;
    vif.csr_req_write = 1'b1;
    vif.csr_req_addr  = addr;
    vif.csr_req_wdata = wdata;
    @(vif.cb);
    h[hart].push(o);
    old = model.pmp[hart].csr_read(addr);
    model.pmp[hart].csr_write(addr, wdata);
    model.expect_fault(hart, o, exp_fault, exp_cause);
    #0.5;
    cycle = crw_log::now;
    vif.csr_req_valid = 1'b0;
    expect_true(vif.cb.csr_req_ready === 1'b1, "CSR request refused out of reset", hart, {20'd0, addr});
    @(vif.cb);
    crw_log::checks++;
    if (vif.cb.csr_rsp_valid !== 1'b1 || vif.cb.csr_rsp_rdata !== old || vif.cb.csr_rsp_error !== 1'b0)
      crw_log::fail("CSR write response", hart, 0, "csrw", {20'd0, addr}, $sformatf("0x%08h", old),
                    $sformatf("valid %b data 0x%08h error %b", vif.cb.csr_rsp_valid, vif.cb.csr_rsp_rdata,
                              vif.cb.csr_rsp_error));
    h[hart].wait_done(o);
    check_op("access not accepted in the cycle after the CSR request", o, o.t_issue == cycle + 1,
             $sformatf("cycle %0d", cycle + 1), $sformatf("cycle %0d", o.t_issue));
    check_op("access in the cycle after a PMP write used the old value", o,
             o.fault == exp_fault && (!exp_fault || o.cause == exp_cause),
             exp_fault ? $sformatf("fault cause %0d", exp_cause) : "no fault",
             o.fault ? $sformatf("fault cause %0d", o.cause) : "no fault");
  endtask

  function crw_op access(int hart, bit priv, bit [4:0] op, bit [31:0] addr);
    crw_op o = mk(op, addr, $urandom());
    o.priv       = priv;
    o.data_delay = 0;
    return o;
  endfunction

  // Same access once before the write, then in the cycle after it
  task automatic step(int hart, bit priv, bit [4:0] op, bit [31:0] addr, bit [11:0] csr, bit [31:0] wdata);
    crw_op prior = access(hart, priv, op, addr);
    crw_op after  = access(hart, priv, op, addr);
    h[hart].exec(prior);
    write_then(hart, csr, wdata, after);
    check_op("PMP write did not change the outcome of the probe", after, after.fault != prior.fault,
             prior.fault ? "no fault" : "fault", after.fault ? "fault" : "no fault");
  endtask

  virtual task body();
    bit [4:0] ops[6] = '{CRW_OP_LW, CRW_OP_SW, CRW_OP_LR, CRW_OP_AMOADD, CRW_OP_SH, CRW_OP_LBU};
    preload(0, REGION_A, 32'hc00);
    drain(0);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct = 0;
      h[k].csr_write(CRW_CSR_PMPADDR0, napot(REGION_A, 1024));
      h[k].csr_write(CRW_CSR_PMPADDR0 + 1, napot(REGION_B, 1024));
    end

    for (int n = 0; n < 12; n++) begin
      int        k  = n % 2;
      bit [4:0]  op = ops[n % 6];
      bit [31:0] a  = REGION_A + 4 * n;
      bit [31:0] b  = REGION_B + 4 * n;
      // grant U-mode access to entry 0, then take it away
      step(k, CRW_PRIV_U, op, a, CRW_CSR_PMPCFG0, {24'h0, 8'h1b});
      step(k, CRW_PRIV_U, op, a, CRW_CSR_PMPCFG0, {24'h0, 8'h00});
      // read-only entry, then read-write, for a store
      h[k].csr_write(CRW_CSR_PMPCFG0, {24'h0, 8'h19});
      step(k, CRW_PRIV_U, CRW_OP_SW, a + 2, CRW_CSR_PMPCFG0, {24'h0, 8'h1b});
      // move entry 0 from region A to region B
      step(k, CRW_PRIV_U, op, b, CRW_CSR_PMPADDR0, napot(REGION_B, 1024));
      step(k, CRW_PRIV_U, op, a, CRW_CSR_PMPADDR0, napot(REGION_A, 1024));
      // entry 1 over region B behind entry 0
      step(k, CRW_PRIV_U, op, b + 32'h40, CRW_CSR_PMPCFG0, {16'h0, 8'h1b, 8'h1b});
      h[k].csr_write(CRW_CSR_PMPCFG0, {24'h0, 8'h00});
    end

    // a locked entry applies to M mode from the next cycle
    for (int k = 0; k < 2; k++) begin
      h[k].csr_write(CRW_CSR_PMPADDR0 + 4, napot(REGION_L, 1024));
      step(k, CRW_PRIV_M, CRW_OP_LW, REGION_L + 8, CRW_CSR_PMPCFG0 + 1, {24'h0, 8'h98});
      h[k].csr_write(CRW_CSR_PMPADDR0 + 5, napot(REGION_L + 32'h400, 1024));
      step(k, CRW_PRIV_M, CRW_OP_SW, REGION_L + 32'h408, CRW_CSR_PMPCFG0 + 1, {16'h0, 8'h99, 8'h98});
    end
  endtask
endclass

// ---------------------------------------------------------------- guard ended by the own hart's write
// Hart 0 arms a guard with an LR answered in cycle L, and hart 1 or DMA
// writes the granule, so that write is held. Hart 0 then performs another
// write or LR, which ends the guard long before its 64 cycles, or a load,
// which lets the guard run out in L + 62. The guard ends in E, which is
// R - 2 for an AMO or LR answered in R, and for a plain store committed in
// t lies from t + 1 to the earlier of t + 6 and L + 62, or from t + 3 to the
// earlier of t + 13 and L + 62 for a store of a partial word, whose write
// grant ends the guard. The held write writes whole words and is granted
// from E + 1 to E + 3 for a DMA beat and E + 6 for a store. Hart
// 1's store is seen through its FENCE W, accepted in the cycle after the
// grant, DMA's through B, presented in the cycle after the grant. Hart 0's
// SC to the granule then fails, because the other agent's write cleared
// the reservation. The agent that is not the held writer loads from or
// writes to the held write's bank meanwhile.
class crw_test_guard_own_write extends crw_test_gaps;
  localparam int DMA_BOUND   = 3;
  localparam int STORE_BOUND = 6;
  localparam int RUN_OUT     = 62;

  bit stop;

  function new(crw_env env);
    super.new(env);
  endfunction

  // The agent that is not the held writer keeps the held write's bank busy
  task automatic bank_noise(int bank, bit by_dma);
    while (!stop) begin
      if (by_dma && h[1].prog.size() < 2) h[1].push(mk(CRW_OP_LW, CRW_TB_PRIV1 + 32 * $urandom_range(0, 63) + 4 * bank));
      if (!by_dma && dma.pending() < 4) dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
      @(h[0].vif.cb);
    end
  endtask

  function crw_op own_op(int kind, bit [31:0] granule);
    crw_op o;
    case (kind)
      0: o = mk(CRW_OP_SW, granule + 32'h800 + 8, $urandom());
      1: o = mk(CRW_OP_SW, granule + 4, $urandom());
      2: o = mk(CRW_OP_AMOADD, granule + 32'h800 + 16, 1);
      3: o = mk(CRW_OP_LR, granule + 32'h800 + 24);
      4: o = mk(CRW_OP_SB, granule + 32'h800 + 3, $urandom());
      default: o = mk(CRW_OP_LW, granule + 32'h800 + 32);
    endcase
    o.data_delay   = 0;
    o.commit_delay = 0;
    return o;
  endfunction

  task automatic round(int n, int kind, bit by_dma);
    bit [31:0]    granule = CRW_TB_SHARED + 32'h1000 + 64 * n;
    bit [31:0]    target  = granule + 4 * (n % 2);
    crw_op        lr      = mk(CRW_OP_LR, granule);
    crw_op        own     = own_op(kind, granule);
    crw_op        sc      = mk(CRW_OP_SC, granule, $urandom());
    crw_op        st;
    crw_op        fe;
    crw_axi_burst b;
    longint       done_at;
    longint       end_min;
    longint       end_max;
    int           bound   = by_dma ? DMA_BOUND : STORE_BOUND;

    h[0].exec(lr);
    if (by_dma) begin
      dma.write_word(target, $urandom());
      b = dma.master.last_burst;
    end else begin
      st = mk(CRW_OP_SW, target, $urandom());
      st.data_delay   = 0;
      st.commit_delay = 0;
      fe = fence(4'b0001, 4'b0001);
      h[1].push(st);
      h[1].push(fe);
    end

    stop = 0;
    fork bank_noise(target[4:2], by_dma); join_none
    wait_edge(lr.t_rsp + 10);
    h[0].exec(own);
    if (by_dma) wait_burst_edge(b, done_at);
    else begin
      h[1].wait_done(fe);
      done_at = fe.t_issue;
    end
    stop = 1;

    // guard end, then the held write's grant is done_at - 1
    if (crw_is_store(own.op)) begin
      bit partial = crw_size(own.op) < 4;
      end_min = own.t_commit + (partial ? 3 : 1);
      end_max = own.t_commit + (partial ? 13 : 6);
      if (lr.t_rsp + RUN_OUT < end_max) end_max = lr.t_rsp + RUN_OUT;
    end else if (crw_is_atomic(own.op)) begin
      end_min = own.t_rsp - 2;
      end_max = own.t_rsp - 2;
    end else begin
      end_min = lr.t_rsp + RUN_OUT;
      end_max = lr.t_rsp + RUN_OUT;
    end

    if (by_dma) check_value("held DMA write not performed", CRW_DMA, own, 32'(CRW_AXI_OKAY), 32'(b.resp));
    check_op("other agent's write granted before the guard ended", own, done_at - 1 > end_min,
             $sformatf("grant after cycle %0d", end_min), $sformatf("cycle %0d", done_at - 1));
    check_op("held write granted late after the end of the guard", own, done_at - 1 <= end_max + bound,
             $sformatf("grant by cycle %0d", end_max + bound), $sformatf("cycle %0d", done_at - 1));
    sc.data_delay = 0;
    h[0].exec(sc);
    check_value("SC after a write of another agent to the granule", 0, sc, 1, sc.rdata);
    crw_log::note($sformatf("round %0d: %s, guard ended in L + %0d to L + %0d, held %s write granted in L + %0d",
                            n, own.name(), end_min - lr.t_rsp, end_max - lr.t_rsp, by_dma ? "DMA" : "hart 1",
                            done_at - 1 - lr.t_rsp));
    wait_quiet();
    env.axi.wait_idle();
  endtask

  virtual task body();
    preload(0, CRW_TB_SHARED + 32'h1000, 32'h1000);
    preload(1, CRW_TB_PRIV1, 32'h800);
    drain(0);
    h[0].gap_pct          = 0;
    h[1].gap_pct          = 0;
    h[0].commit_delay_max = 0;
    h[1].commit_delay_max = 0;
    for (int n = 0; n < 24; n++) round(n, n % 6, (n / 6) % 2);
  endtask
endclass

// ---------------------------------------------------------------- writes at reset
// Hart 1 holds a guard on a granule, so a store of hart 0 and a DMA write to
// it are held and cannot have been granted when reset asserts, 20 cycles
// into the guard's 64. A younger store of hart 0 and a later DMA burst to
// free banks come after them in their own order, and a store that is not
// yet committed is no write at all. All of these must be dropped. Writes
// whose response came before reset (an AMO, an SC and a DMA burst, each with
// reset asserted in the cycle after) must be in the TCM. So must a store of
// a whole word committed five or more cycles before the first reset cycle r
// with nothing older left, and stores followed by a FENCE W,W accepted in
// r - 1, both at a bank that hart 1 and DMA keep busy. An AMO whose write is
// granted in r or r + 1 must be carried out, one with only its fill granted
// by r + 1 must leave its word unchanged, and an AMO at a busy bank cut at
// any point leaves one of the two whole values. Each word is read by both
// harts and DMA and compared exactly.
class crw_test_reset_exact extends crw_test_gaps;
  localparam bit [31:0] BASE = CRW_TB_SHARED + 32'h1800;

  bit [31:0] known[bit [31:0]];
  bit        stop;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic settle(bit [31:0] base, int words);
    for (int i = 0; i < words; i++) begin
      known[base + 4 * i] = $urandom();
      h[0].push(mk(CRW_OP_SW, base + 4 * i, known[base + 4 * i]));
    end
    drain(0);
  endtask

  task automatic reset_now();
    crw_reset_ctl::assert_req = 1;
    while (!env.in_reset) env.cycles(1);
    while (env.in_reset) env.cycles(1);
    env.cycles(2);
    wait_quiet();
    env.axi.wait_idle();
  endtask

  task automatic held_round(int n);
    bit [31:0]    granule = BASE + 32 * n;
    bit [31:0]    free0   = BASE + 32'h400 + 32 * n + 4 * (n % 8);
    bit [31:0]    free1   = BASE + 32'h400 + 32 * n + 4 * ((n + 3) % 8);
    bit [31:0]    late    = BASE + 32'h400 + 32 * n + 4 * ((n + 5) % 8);
    bit [31:0]    lost[$];
    crw_op        lr      = mk(CRW_OP_LR, granule + 4 * (n % 2));
    crw_op        held    = mk(CRW_OP_SW, granule + 4 * ((n + 1) % 2), $urandom());
    crw_op        behind  = mk(CRW_OP_SW, free0, $urandom());
    crw_op        pending = mk(CRW_OP_SW, late, $urandom());
    crw_axi_burst first;
    crw_axi_burst second;

    h[1].exec(lr);
    held.commit_delay    = 0;
    behind.commit_delay  = 0;
    pending.commit_delay = 200;
    h[0].push(held);
    h[0].push(behind);
    h[0].push(pending);
    dma.write_word(granule + 4 * (n % 2), $urandom());
    first = dma.master.last_burst;
    dma.write_word(free1, $urandom());
    second = dma.master.last_burst;
    lost = {granule, granule + 4, free0, free1, late};

    wait_edge(lr.t_rsp + 20);
    check_op("held store not committed before reset", held, held.committed && behind.committed && !pending.committed,
             "two stores committed, one not", "other");
    expect_true(!first.done && !second.done, "DMA write to a guarded granule answered", CRW_DMA, granule);
    reset_now();
    foreach (lost[i]) check_word_everywhere("write not granted at reset reached the TCM", lost[i], known[lost[i]]);
  endtask

  // kind 0: AMO, 1: SC, 2: DMA write, each answered in the cycle before reset
  task automatic done_round(int n, int kind);
    bit [31:0] word = BASE + 32'h800 + 32 * n + 4 * (n % 8);
    bit [31:0] value;
    if (kind == 2) begin
      crw_axi_burst b;
      value = $urandom();
      dma.write_word(word, value);
      b = dma.master.last_burst;
      while (!b.done) @(h[0].vif.cb);
      crw_reset_ctl::assert_req = 1;
      expect_true(!b.aborted && b.resp == CRW_AXI_OKAY, "DMA write before reset", CRW_DMA, word);
    end else begin
      crw_op o;
      if (kind == 1) begin
        crw_op lr = mk(CRW_OP_LR, word);
        h[0].exec(lr);
        o = mk(CRW_OP_SC, word, $urandom());
        value = o.sdata;
      end else begin
        o = mk(CRW_OP_AMOADD, word, $urandom());
        value = known[word] + o.sdata;
      end
      o.data_delay = 0;
      h[0].push(o);
      while (!o.answered) begin
        @(h[0].vif.cb);
        #0.5;
      end
      crw_reset_ctl::assert_req = 1;
      if (o.rsp_data !== 0 && kind == 1) value = known[word];
      check_op("atomic before reset", o, !o.rsp_fault, "no fault", "fault");
    end
    reset_now();
    known[word] = value;
    check_word_everywhere("write answered before reset lost", word, value);
  endtask

  // ------------------------------------------------------------ reset at a chosen cycle
  task automatic step();
    @(h[0].vif.cb);
    #0.5;
  endtask

  task automatic bank_noise(int bank);
    while (!stop) begin
      if (h[1].prog.size() < 2) h[1].push(mk(CRW_OP_LW, CRW_TB_PRIV1 + 32 * $urandom_range(0, 63) + 4 * bank));
      if (dma.pending() < 4) dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
      @(h[0].vif.cb);
    end
  endtask

  task automatic wait_reset(longint r);
    while (!env.in_reset) env.cycles(1);
    expect_true(env.reset_cycle == r, "reset not in the intended cycle", 0, 0, $sformatf("cycle %0d", r),
                $sformatf("cycle %0d", env.reset_cycle));
    stop = 1;
    while (env.in_reset) env.cycles(1);
    env.cycles(2);
    wait_quiet();
    env.axi.wait_idle();
  endtask

  // The reset driver takes a request at the next edge and lowers rst_ni
  // inside the cycle after it, so a request made just after edge r - 2
  // makes r the first cycle that ends with rst_ni low.
  task automatic reset_at(longint r);
    #0.5;
    while (crw_log::now < r - 2) step();
    expect_true(crw_log::now == r - 2, "reset requested too late for its cycle", 0, 0,
                $sformatf("cycle %0d", r - 2), $sformatf("cycle %0d", crw_log::now));
    crw_reset_ctl::assert_req = 1;
    wait_reset(r);
  endtask

  function bit [31:0] changed(bit [31:0] word);
    bit [31:0] value = $urandom();
    return (value == known[word]) ? ~value : value;
  endfunction

  function bit [31:0] operand(bit [4:0] op, bit [31:0] old);
    bit [31:0] value;
    do value = $urandom(); while (crw_amo_apply(op, old, value) == old);
    return value;
  endfunction

  // ------------------------------------------------------------ committed writes kept
  // A lone store of a whole word committed in t, at a bank kept busy by hart
  // 1 and DMA, with r from t + 5 to t + 7
  task automatic store_round(int n);
    bit [31:0] word = BASE + 32'ha00 + 32 * n + 4 * (n % 8);
    crw_op     s    = mk(CRW_OP_SW, word, changed(word));
    drain(0);
    stop = 0;
    fork bank_noise(word[4:2]); join_none
    env.cycles(4);
    s.data_delay   = 0;
    s.commit_delay = 0;
    h[0].push(s);
    while (!s.committed) step();
    reset_at(s.t_commit + 5 + n % 3);
    known[word] = s.sdata;
    check_word_everywhere("store committed by r - 5 lost at reset", word, s.sdata);
  endtask

  // Stores at a busy bank followed by a FENCE W,W, with reset asserted
  // inside the cycle in which the FENCE is accepted, so that r follows it
  task automatic fence_round(int n);
    crw_op  stores[$];
    crw_op  fe    = fence(4'b0001, 4'b0001);
    longint r     = -1;
    drain(0);
    stop = 0;
    fork bank_noise(n % 8); join_none
    env.cycles(4);
    for (int i = 0; i < 2 + n % 3; i++) begin
      bit [31:0] word = BASE + 32'hb00 + 32 * n + 4 * ((n + i) % 8);
      crw_op     s    = mk(CRW_OP_SW, word, changed(word));
      s.commit_delay = 0;
      stores.push_back(s);
      h[0].push(s);
    end
    h[0].push(fe);

    // ready is settled once the agent has driven the cycle
    for (int i = 0; i < 2000 && r < 0; i++) begin
      @(h[0].vif.cb);
      #2.5;
      if (h[0].pending == fe && h[0].vif.req_valid === 1'b1 && h[0].vif.req_ready === 1'b1) begin
        crw_reset_ctl::assert_req = 1;
        r = crw_log::now + 2;
      end
    end
    expect_true(r >= 0, "FENCE W,W never accepted", 0, 0);
    if (r < 0) return;
    wait_reset(r);
    check_op("FENCE not accepted in the cycle before reset", fe, fe.issued && fe.t_issue == r - 1,
             $sformatf("cycle %0d", r - 1), fe.issued ? $sformatf("cycle %0d", fe.t_issue) : "not accepted");
    foreach (stores[i]) begin
      known[stores[i].addr] = stores[i].sdata;
      check_word_everywhere("store before an accepted FENCE W lost at reset", stores[i].addr, stores[i].sdata);
    end
  endtask

  // ------------------------------------------------------------ AMO cut by reset
  // A second AMO committed in the cycle after the first one's response R1 is
  // first offered in R1 + 2, and at a free bank its fill is granted then and
  // its write in R1 + 4. With r = R1 + 4 or R1 + 3 its write is granted in r
  // or r + 1 and it must be carried out. With r = R1 + 2 only its fill is
  // granted by r + 1, so it must leave its word unchanged.
  task automatic amo_pair_round(int n);
    bit [4:0]  ops[3]  = '{CRW_OP_AMOSWAP, CRW_OP_AMOADD, CRW_OP_AMOXOR};
    bit [4:0]  op      = ops[(n / 3) % 3];
    bit [31:0] a1      = BASE + 32'hc00 + 32 * n + 4 * 1;
    bit [31:0] a2      = BASE + 32'hc00 + 32 * n + 4 * 6;
    int        shift   = 2 + n % 3;
    bit        carried = shift >= 3;
    crw_op     first   = mk(CRW_OP_AMOADD, a1, operand(CRW_OP_AMOADD, known[a1]));
    crw_op     second  = mk(op, a2, operand(op, known[a2]));
    bit [31:0] expected;
    string     what;
    longint    r;
    drain(0);
    env.cycles(8);
    first.data_delay  = 0;
    second.data_delay = 0;
    h[0].push(first);
    h[0].push(second);
    while (!first.answered) step();
    r = first.t_rsp + shift;
    reset_at(r);
    check_op("second AMO not committed before reset", second, second.committed && second.t_commit < r,
             $sformatf("commit before cycle %0d", r),
             second.committed ? $sformatf("cycle %0d", second.t_commit) : "no commit");

    known[a1] = crw_amo_apply(first.op, known[a1], first.sdata);
    check_word_everywhere("AMO answered before reset lost", a1, known[a1]);
    expected = carried ? crw_amo_apply(second.op, known[a2], second.sdata) : known[a2];
    case (shift)
      4:       what = "AMO with its write granted in r not carried out";
      3:       what = "AMO with its write granted in r + 1 not carried out";
      default: what = "AMO with only its fill granted by r + 1 not dropped whole";
    endcase
    check_word_everywhere(what, a2, expected);
    known[a2] = expected;
  endtask

  // An AMO at a busy bank with r anywhere from its C2 to C10 leaves either
  // its whole result or the old word. It leaves its result once it has
  // answered, and the old word when its commit came in r or later, because
  // the commit is then ignored.
  task automatic amo_busy_round(int n, ref int outcomes[2]);
    bit [4:0]  ops[3] = '{CRW_OP_AMOADD, CRW_OP_AMOXOR, CRW_OP_AMOSWAP};
    bit [31:0] word   = BASE + 32'hd00 + 32 * n + 4 * (n % 8);
    crw_op     o      = mk(ops[n % 3], word, operand(ops[n % 3], known[word]));
    bit [31:0] result = crw_amo_apply(o.op, known[word], o.sdata);
    bit [31:0] seen;
    longint    r;
    drain(0);
    stop = 0;
    fork bank_noise(word[4:2]); join_none
    env.cycles(8);
    o.data_delay = 0;
    h[0].push(o);
    while (!o.issued) step();
    r = o.t_issue + 2 + $urandom_range(0, 8);
    reset_at(r);

    hart_word(1, word, seen);
    crw_log::checks++;
    if (seen !== known[word] && seen !== result)
      crw_log::fail("AMO cut by reset left a partial or other value", 0, o.tag, o.name(), word,
                    $sformatf("0x%08h or 0x%08h", known[word], result), $sformatf("0x%08h", seen));
    if (o.answered) check_value("AMO answered before reset lost", 0, o, result, seen);
    if (!o.committed || o.t_commit >= r) check_value("AMO performed without a commit before reset", 0, o, known[word], seen);
    outcomes[seen === result]++;
    known[word] = seen;
    check_word_everywhere("AMO outcome not the same for every agent", word, seen);
  endtask

  virtual task body();
    int outcomes[2];
    settle(BASE, 32'h380);
    preload(0, CRW_TB_DMA, 32'h800);
    preload(1, CRW_TB_PRIV1, 32'h800);
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    for (int n = 0; n < 8; n++) begin
      held_round(n);
      done_round(n, n % 3);
    end
    for (int n = 0; n < 8; n++) begin
      store_round(n);
      fence_round(n);
      amo_pair_round(n);
      amo_busy_round(n, outcomes);
    end
    crw_log::note($sformatf("AMOs cut at a busy bank: %0d left the old word, %0d their result", outcomes[0], outcomes[1]));
  endtask
endclass

// ---------------------------------------------------------------- commit around the first reset cycle
// A commit presented in r - 1, r or r + 1 is taken like any other. Hart 0
// presents the commit of a store, an AMO or an SC (after its own LR) in one
// of these cycles, at a bank no other agent uses, with nothing older left to
// write. A store or SC committed in c is first offered in c + 1 and granted
// there, so it is carried out when c is r - 1 or r and dropped when c is
// r + 1. An AMO has its fill granted in c + 1 and its write two cycles
// later, after r + 1 in every case, so it leaves its word unchanged. The
// cycle of the commit is read at the port. Each word is read by both harts
// and DMA and compared exactly.
class crw_test_reset_commit extends crw_test_reset_exact;
  localparam bit [31:0] AREA       = BASE + 32'he00;
  localparam int        HOLD_COMMIT = 8;
  localparam int        AMO_COMMIT  = 6;

  longint cmt_edge[bit [5:0]];

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic watch_commits();
    forever begin
      @(h[0].vif.cb);
      #0.5;
      if (h[0].vif.cb.cmt_valid === 1'b1) cmt_edge[h[0].vif.cb.cmt_tag] = crw_log::now;
    end
  endtask

  // kind 0: SW, 1: AMOADD, 2: AMOXOR, 3: SC after an LR
  // place: commit in r - 1, r or r + 1
  task automatic round(int n, int kind, int place);
    bit [31:0] word = AREA + 32 * n + 4 * (n % 8);
    bit [4:0]  op;
    crw_op     o;
    bit [31:0] result;
    bit [31:0] expected;
    longint    c;
    string     when;
    drain(0);
    env.cycles(8);
    case (kind)
      0: begin
        o = mk(CRW_OP_SW, word, changed(word));
        o.commit_delay = HOLD_COMMIT;
        result = o.sdata;
      end
      3: begin
        crw_op lr = mk(CRW_OP_LR, word);
        h[0].exec(lr);
        o = mk(CRW_OP_SC, word, changed(word));
        o.commit_early = AMO_COMMIT;
        result = o.sdata;
      end
      default: begin
        op = (kind == 1) ? CRW_OP_AMOADD : CRW_OP_AMOXOR;
        o = mk(op, word, operand(op, known[word]));
        o.commit_early = AMO_COMMIT;
        result = crw_amo_apply(op, known[word], o.sdata);
      end
    endcase
    o.data_delay = 0;
    h[0].push(o);
    if (kind == 0) begin
      while (!o.answered) step();
      c = o.t_rsp + 1 + HOLD_COMMIT;
    end else begin
      while (!o.issued) step();
      c = o.t_issue + AMO_COMMIT;
    end
    cmt_edge.delete(o.tag);
    reset_at(c + 1 - place);

    check_op("commit not presented in the intended cycle", o, cmt_edge.exists(o.tag) && cmt_edge[o.tag] == c,
             $sformatf("cycle %0d", c), cmt_edge.exists(o.tag) ? $sformatf("cycle %0d", cmt_edge[o.tag]) : "none");
    check_op("commit around r not taken by the testbench", o, o.committed && o.t_commit == c,
             $sformatf("committed in cycle %0d", c), o.committed ? $sformatf("cycle %0d", o.t_commit) : "not committed");
    case (place)
      0:       when = "r - 1";
      1:       when = "r";
      default: when = "r + 1";
    endcase
    expected = (place < 2 && !crw_is_amo(o.op)) ? result : known[word];
    known[word] = expected;
    if (expected == result)
      check_word_everywhere($sformatf("%s committed in %s not performed", o.name(), when), word, expected);
    else
      check_word_everywhere($sformatf("%s committed in %s, with its write grant after r + 1, performed", o.name(),
                                      when), word, expected);
    crw_log::note($sformatf("round %0d: %s committed in %s", n, o.name(), when));
  endtask

  virtual task body();
    settle(AREA, 192);
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    fork watch_commits(); join_none
    for (int n = 0; n < 24; n++) round(n, n % 4, (n / 4) % 3);
  endtask
endclass

// ---------------------------------------------------------------- second barrier op
// Hart 1 arms a guard with an LR, so hart 0's store to the granule is held.
// Hart 0 then issues a barrier op behind the store (FENCE R,R, AMO.aq or
// LR.aq), which stays pending until the store has performed, an op that is
// no barrier, and a second barrier op. The store performs only after hart
// 1's SC is committed or the guard has run out, so the second barrier op
// must be accepted after that, and the op between them before it.
class crw_test_barrier_wait extends crw_test_gaps;
  function new(crw_env env);
    super.new(env);
  endfunction

  function crw_op barrier(int kind, bit [31:0] addr);
    crw_op o;
    case (kind)
      0: o = fence(4'b0010, 4'b0010);
      1: begin o = mk(CRW_OP_AMOADD, addr, 1); o.aq = 1; end
      2: begin o = mk(CRW_OP_LR, addr); o.aq = 1; end
      3: o = fence(4'b0100, 4'b0010);
      default: begin o = mk(CRW_OP_AMOSWAP, addr, $urandom()); o.aq = 1; o.rl = 1; end
    endcase
    o.data_delay = 0;
    return o;
  endfunction

  task automatic round(int n, int first_kind, int second_kind, bit expire);
    bit [31:0] granule = CRW_TB_SHARED + 32'h1c00 + 32 * n;
    bit [31:0] other   = CRW_TB_SHARED + 32'h1c00 + 32'h400 + 32 * n;
    crw_op     lr      = mk(CRW_OP_LR, granule);
    crw_op     sc;
    crw_op     st      = mk(CRW_OP_SW, granule + 4, $urandom());
    crw_op     first   = barrier(first_kind, other);
    crw_op     between = (first_kind == 0) ? mk(CRW_OP_AMOADD, other + 4, 1) : fence(4'b0010, 4'b0001);
    crw_op     second  = barrier(second_kind, other + 8);
    longint    freed_at;

    h[1].exec(lr);
    st.data_delay      = 0;
    st.commit_delay    = 0;
    between.data_delay = 0;
    h[0].push(st);
    h[0].push(first);
    h[0].push(between);
    h[0].push(second);
    if (expire) begin
      freed_at = lr.t_commit + 60;
    end else begin
      wait_edge(lr.t_rsp + 24);
      sc = mk(CRW_OP_SC, granule, $urandom());
      sc.data_delay = 0;
      h[1].exec(sc);
      check_value("SC with the guard holding the other write", 1, sc, 0, sc.rdata);
      freed_at = sc.t_commit;
    end
    h[0].wait_quiet();
    check_op("op without a barrier held at the port", between, between.t_issue < freed_at,
             $sformatf("before cycle %0d", freed_at), $sformatf("cycle %0d", between.t_issue));
    check_op("second barrier op accepted while the first was pending", second, second.t_issue > freed_at,
             $sformatf("after cycle %0d", freed_at), $sformatf("cycle %0d", second.t_issue));
    crw_log::note($sformatf("round %0d: %s then %s, guard %s, second accepted %0d cycles after the first",
                            n, first.name(), second.name(), expire ? "ran out" : "ended by SC",
                            second.t_issue - first.t_issue));
    wait_quiet();
  endtask

  virtual task body();
    preload(0, CRW_TB_SHARED + 32'h1c00, 32'h800);
    drain(0);
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    for (int n = 0; n < 18; n++) round(n, n % 3, (n / 3) % 5, (n % 4) == 3);
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_gaps(string name, crw_env env);
  case (name)
    "isa_misaligned":      begin crw_test_isa t = new(env, "misaligned");  return t; end
    "split_store_order":   begin crw_test_split_store_order t = new(env);  return t; end
    "merged_store_event":  begin crw_test_merged_store_event t = new(env); return t; end
    "ldq_full":            begin crw_test_ldq_full t = new(env);           return t; end
    "split_store_slots":   begin crw_test_split_store_slots t = new(env);  return t; end
    "slot_busy":           begin crw_test_slot_busy t = new(env);          return t; end
    "pmp_next_cycle":      begin crw_test_pmp_next_cycle t = new(env);     return t; end
    "guard_own_write":     begin crw_test_guard_own_write t = new(env);    return t; end
    "reset_exact":         begin crw_test_reset_exact t = new(env);        return t; end
    "reset_commit":        begin crw_test_reset_commit t = new(env);       return t; end
    "barrier_wait":        begin crw_test_barrier_wait t = new(env);       return t; end
    default: return null;
  endcase
endfunction
