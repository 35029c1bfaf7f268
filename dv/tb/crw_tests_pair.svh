// ============================================================================
// crw_tests_pair.svh : pair write and early fill drain tests
// ============================================================================

// ---------------------------------------------------------------- shared steps
class crw_test_pair extends crw_test_closure;
  localparam bit [31:0] PAIR_AREA  = 32'h0000_8000;
  localparam bit [31:0] NOISE_AREA = 32'h0000_E000;
  localparam int        SC_AT      = 24;

  bit     stop_noise;
  bit     stop_reader;
  int     readers;
  crw_op  reads[$];
  bit     watching;
  longint written_at[bit [31:0]];

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 300000;
  endfunction

  function bit [31:0] pair_word(int n, int bank, int row = 0);
    return PAIR_AREA + 32'h1000 + 32'h100 * n + 32 * row + 4 * bank;
  endfunction

  function crw_op user(crw_op o);
    o.priv = CRW_PRIV_U;
    return o;
  endfunction

  // Known words, written by hart 0 and drained
  task automatic settle_words(bit [31:0] words[$]);
    foreach (words[i]) begin
      known[words[i]] = model.fresh_value(words[i], 4);
      h[0].push(mk(CRW_OP_SW, words[i], known[words[i]]));
    end
    drain(0);
  endtask

  function crw_op fresh_store(bit [4:0] op, bit [31:0] addr);
    return st(op, addr, model.fresh_value(addr, crw_size(op)));
  endfunction

  // Known words after a store, byte by byte
  function void apply(crw_op s);
    for (int i = 0; i < crw_size(s.op); i++) begin
      bit [31:0] a = s.addr + i;
      bit [31:0] w = {a[31:2], 2'b00};
      known[w][8*a[1:0] +: 8] = s.sdata[8*i +: 8];
    end
  endfunction

  function bit [31:0] written_value(bit [31:0] w, crw_op s);
    bit [31:0] v = known[w];
    for (int i = 0; i < crw_size(s.op); i++) begin
      bit [31:0] a = s.addr + i;
      if ({a[31:2], 2'b00} == w) v[8*a[1:0] +: 8] = s.sdata[8*i +: 8];
    end
    return v;
  endfunction

  // Stored word and the value every agent reads
  task automatic check_final(string what, bit [31:0] words[$], bit clean = 1);
    foreach (words[i]) begin
      bit [31:0] w = words[i];
      if (clean) expect_clean({what, ": stored word"}, w, known[w]);
      else begin
        bit [38:0] cw = cw_read(w);
        crw_log::checks++;
        if (crw_ecc_code::kind(crw_ecc_code::syndrome(cw)) == CRW_ECC_UE || crw_ecc_code::correct(cw) !== known[w])
          crw_log::fail({what, ": stored word"}, -1, 0, "ram", w, $sformatf("data 0x%08h, clean or CE", known[w]),
                        $sformatf("codeword 0x%010h", cw));
      end
      check_word_everywhere({what, ": word read back"}, w, known[w]);
    end
  endtask

  // Cycle in which each word first holds its new value, from the RAM at
  // every edge: a write granted in cycle t is in the RAM at the edge that
  // ends t.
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

  // ------------------------------------------------------------- traffic
  task automatic load_noise(int hart, int bank);
    while (!stop_noise) begin
      if (h[hart].prog.size() < 2) h[hart].push(mk(CRW_OP_LW, NOISE_AREA + 32 * $urandom_range(0, 31) + 4 * bank));
      @(h[0].vif.cb);
    end
  endtask

  task automatic dma_noise(int bank);
    while (!stop_noise) begin
      if (dma.pending() < 4) dma.write_word(NOISE_AREA + 32'h400 + 32 * $urandom_range(0, 31) + 4 * bank, $urandom());
      @(h[0].vif.cb);
    end
  endtask

  task automatic quiet_noise();
    stop_noise = 1;
    quiet_all();
    stop_noise = 0;
  endtask

  // Loads of the words in turn, one request kept waiting
  task automatic reader(int hart, bit [31:0] words[$]);
    int k = 0;
    readers++;
    while (!stop_reader) begin
      if (h[hart].prog.size() < 1) begin
        crw_op o = ld(CRW_OP_LW, words[k % words.size()]);
        k++;
        reads.push_back(o);
        h[hart].push(o);
      end
      @(h[0].vif.cb);
    end
    h[hart].wait_quiet();
    readers--;
  endtask

  task automatic stop_readers();
    stop_reader = 1;
    while (readers > 0) @(h[0].vif.cb);
    stop_reader = 0;
  endtask

  // A read of first that returned its new value must be followed by reads
  // of then that return its new value. A load reads in the cycle two before
  // its response, so the responses give the order of the reads.
  function int judge_order(string what, bit [31:0] first, bit [31:0] first_new, bit [31:0] then, bit [31:0] then_new);
    int     bad = 0;
    longint seen_new = CRW_NEVER;
    crw_op  witness;
    foreach (reads[i]) begin
      crw_op o = reads[i];
      if (!o.done || o.killed || o.fault || o.addr != first || o.rdata !== first_new) continue;
      if (o.t_rsp < seen_new) begin
        seen_new = o.t_rsp;
        witness  = o;
      end
    end
    if (witness == null) return 0;
    foreach (reads[i]) begin
      crw_op o = reads[i];
      if (!o.done || o.killed || o.fault || o.addr != then || o.t_rsp < seen_new) continue;
      crw_log::checks++;
      if (o.rdata !== then_new && bad++ == 0)
        crw_log::fail(what, o.hart, o.tag, o.name(), o.addr,
                      $sformatf("0x%08h, as 0x%08h read 0x%08h by cycle %0d", then_new, first, first_new, seen_new - 2),
                      $sformatf("0x%08h read in cycle %0d", o.rdata, o.t_rsp - 2));
    end
    return 1;
  endfunction

  // Latest write grant of the stores from their commits when nothing holds
  // them: each write adds up to 6 cycles for whole words or 13 with a
  // partial word after the later of its commit and the write before it.
  function longint write_bound(crw_op s[$]);
    longint w = -1;
    foreach (s[i]) begin
      bit [3:0] m0;
      bit [3:0] m1;
      bit [31:0] lanes;
      bit       partial = 0;
      longint   from = (s[i].t_commit > w) ? s[i].t_commit : w;
      int       size = crw_size(s[i].op);
      if (s[i].addr[1:0] + size > 4) partial = 1;
      else begin
        store_lanes(s[i].op, s[i].addr, s[i].sdata, m0, lanes);
        partial = m0 != 4'hf;
      end
      w = from + (partial ? 13 : 6);
    end
    return w;
  endfunction

  function void check_bound(string what, crw_op s[$], crw_op fe);
    longint last = write_bound(s);
    check_op({what, ": FENCE W later than the worst-case write grants allow"}, fe, fe.issued && fe.t_issue <= last + 1,
             $sformatf("by cycle %0d", last + 1), fe.issued ? $sformatf("cycle %0d", fe.t_issue) : "not accepted");
  endfunction

  task automatic take_guard(bit [31:0] w, output crw_op lr);
    lr = atomic_op(CRW_OP_LR, w);
    h[1].exec(lr);
  endtask

  task automatic sc_at(crw_op lr, bit [31:0] w, output crw_op sc);
    sc = atomic_op(CRW_OP_SC, w, model.fresh_value(w, 4));
    if (crw_log::now < lr.t_rsp + SC_AT) step_to(lr.t_rsp + SC_AT);
    h[1].push(sc);
    h[1].wait_done(sc);
  endtask

  function void setup_harts();
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
  endfunction
endclass

// ---------------------------------------------------------------- younger byte store merged while the oldest waits
// Hart 0 writes a word at bank 4, a byte at bank 1 and, uncommitted for some
// cycles, bytes at bank 0 of the same 64-bit word and of the next row. The
// word at bank 4 is held by an LR guard of hart 1 on its granule, or waits
// at a bank that hart 1 and DMA keep busy. The byte at bank 0 is committed
// while the byte at bank 1 is still buffered, so it merges into that write,
// and the byte of the next row may take its fill before its commit. In the
// rounds with CEs planted in both words at bank 0, each of them must be
// filled once.
class crw_test_pair_merge extends crw_test_pair;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, int mode);
    bit        held  = mode != 1;
    bit        ce    = mode == 2;
    bit [31:0] b     = PAIR_AREA + 32'h100 + 32'h200 * n;
    bit [31:0] lr_w  = b + 32'h14;
    bit [31:0] words[$] = '{b, b + 32'h4, b + 32'h10, b + 32'h14, b + 32'h20};
    string     what  = $sformatf("round %0d, oldest %s%s", n, held ? "held by a guard" : "at a busy bank",
                                 ce ? ", CEs at bank 0" : "");
    int        off   = (n < 3) ? 0 : $urandom_range(0, 3);
    crw_op     old4  = fresh_store(CRW_OP_SW, b + 32'h10);
    crw_op     byte1 = fresh_store(CRW_OP_SB, b + 32'h4 + off);
    crw_op     byte0 = fresh_store(CRW_OP_SB, b + off);
    crw_op     next0 = fresh_store(CRW_OP_SB, b + 32'h20 + (3 - off));
    crw_op     load0 = ld(CRW_OP_LW, b);
    crw_op     fe    = fence(4'b0001, 4'b0001);
    crw_op     lr;
    crw_op     sc;
    crw_op     all[$];
    bit [38:0] planted;
    bit [31:0] cnt;

    settle_words(words);
    if (ce) begin
      plant(b, $urandom_range(0, 38), -1, planted);
      plant(b + 32'h20, $urandom_range(0, 38), -1, planted);
      clear_errors(0);
    end
    byte0.commit_delay = held ? 8 : 2 + n % 3;
    next0.commit_delay = n % 2;
    all = '{old4, byte1, byte0, next0};
    if (held) take_guard(lr_w, lr);
    else fork
      load_noise(1, 4);
      dma_noise(4);
    join_none
    env.cycles(2);
    foreach (all[i]) h[0].push(all[i]);
    if (!ce) h[0].push(load0);
    h[0].push(fe);
    if (held) begin
      sc_at(lr, lr_w, sc);
      check_value({what, ": SC over a held store"}, 1, sc, 0, sc.rdata);
      check_op({what, ": byte store at bank 0 committed after the guard ended"}, byte0,
               byte0.committed && byte0.t_commit <= sc.t_rsp - 2, $sformatf("by cycle %0d", sc.t_rsp - 2),
               $sformatf("cycle %0d", byte0.t_commit));
      check_op({what, ": FENCE W accepted while the oldest store was held"}, fe, !fe.issued || fe.t_issue > sc.t_rsp - 2,
               $sformatf("after cycle %0d", sc.t_rsp - 2), $sformatf("cycle %0d", fe.t_issue));
    end
    h[0].wait_done(fe);
    if (!held) quiet_noise();
    quiet_all();

    // One fill of each word with a CE: the merged byte's word is filled once
    // for the merged write, whichever store made the fill.
    if (ce) begin
      quiet_cycles(4);
      csr_rd(0, CRW_CSR_ECCCNT, cnt);
      crw_log::checks++;
      if (cnt !== 32'd2)
        crw_log::fail({what, ": fills of the two words with a CE"}, 0, byte0.tag, byte0.name(), b, "CE 2 UE 0",
                      $sformatf("CE %0d UE %0d", cnt[15:0], cnt[31:16]));
    end
    if (held) known[lr_w] = sc.sdata;
    foreach (all[i]) apply(all[i]);
    if (!ce) check_value({what, ": load after the merged byte"}, 0, load0, known[b], load0.rdata);
    if (!held) check_bound(what, all, fe);
    if (held) count_case("younger byte committed before the write of the older byte");
    check_final(what, words);
    crw_log::note($sformatf("%s: commits c %s %s %s %s, FENCE c %s", what, offset(0),
                            offset(byte1.t_commit - old4.t_commit), offset(byte0.t_commit - old4.t_commit),
                            offset(next0.t_commit - old4.t_commit), offset(fe.t_issue - old4.t_commit)));
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < 9; n++) round(n, n % 3);
    expect_cases('{"younger byte committed before the write of the older byte"});
  endtask
endclass

// ---------------------------------------------------------------- INT8 output loop
// Hart 0 writes 64 bytes, two words at every bank, as an output loop of
// byte stores, in address order or column by column so that consecutive
// bytes go to different banks. Hart 1 and DMA read the words meanwhile.
class crw_test_pair_int8 extends crw_test_pair;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic dma_reads(bit [31:0] out);
    while (!stop_noise) begin
      crw_axi_burst rb;
      if (dma.pending() < 2) dma_read(out + 8 * $urandom_range(0, 7), 1, rb);
      @(h[0].vif.cb);
    end
  endtask

  task automatic round(int n);
    bit [31:0] out   = PAIR_AREA + 32'h2000 + 32'h40 * n;
    bit        cols  = n % 2;
    string     what  = $sformatf("round %0d, %s", n, cols ? "column by column" : "in address order");
    bit [31:0] words[$];
    crw_op     bytes[$];
    crw_op     fe    = fence(4'b0001, 4'b0001);
    for (int i = 0; i < 16; i++) words.push_back(out + 4 * i);
    settle_words(words);
    h[0].commit_delay_max = n % 3;
    h[0].gap_pct          = (n % 4 == 3) ? 20 : 0;
    for (int i = 0; i < 64; i++) begin
      bit [31:0] a = cols ? out + 4 * (i % 16) + i / 16 : out + i;
      crw_op     s = mk(CRW_OP_SB, a, model.fresh_value(a, 1));
      s.data_delay = (n % 4 == 2) ? -1 : 0;
      bytes.push_back(s);
    end
    fork
      reader(1, words);
      dma_reads(out);
    join_none
    foreach (bytes[i]) h[0].push(bytes[i]);
    h[0].push(fe);
    h[0].wait_done(fe);
    stop_readers();
    stop_noise = 1;
    quiet_all();
    stop_noise = 0;
    reads.delete();
    foreach (bytes[i]) apply(bytes[i]);
    check_final(what, words);
    crw_log::note($sformatf("%s: 64 bytes from cycle %0d, FENCE W in cycle %0d", what, bytes[0].t_issue, fe.t_issue));
    h[0].commit_delay_max = 0;
    h[0].gap_pct          = 0;
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < 12; n++) round(n);
  endtask
endclass

// ---------------------------------------------------------------- last half of the oldest lost at its bank
// The oldest store of hart 0 writes both words of one 64-bit word (banks 0
// and 1). Hart 1 loads at bank 1 and DMA writes there, so the upper half can
// lose its turn, while the next store goes to bank 5, where only hart 1's
// reads of that word come. The halves may be written in either order, but
// the next store must not be seen before either of them, and all three
// words must be written. The write cycles are read from the RAM at every
// edge, and hart 1's misaligned loads over both halves show at the ports
// when the halves were written in different cycles.
class crw_test_pair_lost_half extends crw_test_pair;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n);
    bit [31:0] lower = pair_word(n, 0);
    bit [31:0] upper = pair_word(n, 1);
    bit [31:0] next  = pair_word(n, 5);
    bit [31:0] words[$] = '{lower, upper, next};
    string     what  = $sformatf("round %0d", n);
    crw_op     first = fresh_store(CRW_OP_SW, lower + 2);
    crw_op     second = fresh_store((n % 3 == 2) ? CRW_OP_SH : CRW_OP_SW, next + ((n % 3 == 2) ? 2 : 0));
    crw_op     fe    = fence(4'b0001, 4'b0001);
    bit [31:0] new_lower;
    bit [31:0] new_upper;
    bit [31:0] new_next;
    bit [31:0] pattern[$];

    settle_words(words);
    new_lower = written_value(lower, first);
    new_upper = written_value(upper, first);
    new_next  = written_value(next, second);
    if (n % 2) pattern = '{upper, lower + 2, upper, next};
    else pattern = '{lower + 2, upper, next, upper, lower};
    reads.delete();
    watching = 1;
    fork
      reader(1, pattern);
      dma_noise(1);
      watch_words('{lower, upper, next}, '{new_lower, new_upper, new_next});
    join_none
    env.cycles(3 + n % 4);
    h[0].push(first);
    h[0].push(second);
    h[0].push(fe);
    h[0].wait_done(fe);
    env.cycles(4);
    watching = 0;
    stop_readers();
    quiet_noise();

    // write cycles in the RAM
    if (written_at.exists(lower) && written_at.exists(upper) && written_at.exists(next)) begin
      longint half = (written_at[lower] > written_at[upper]) ? written_at[lower] : written_at[upper];
      check_op({what, ": next store written before a half of the oldest"}, second, written_at[next] >= half,
               $sformatf("cycle %0d or later", half), $sformatf("cycle %0d", written_at[next]));
      if (written_at[upper] > written_at[lower]) count_case("upper half written after the lower half in the RAM");
      if (written_at[upper] < written_at[lower]) count_case("lower half written after the upper half in the RAM");
      if (written_at[next] == half) count_case("next store written with the last half");
    end else begin
      crw_log::checks++;
      crw_log::fail({what, ": a word never held its new value"}, 0, first.tag, first.name(), lower,
                    "lower, upper and next words written", $sformatf("%0d of 3", written_at.num()));
    end

    // the two halves may be written in either order, the next store only after both
    if (judge_order({what, ": next store seen before the upper half of the oldest"}, next, new_next, upper, new_upper))
      count_case("next store read new");
    void'(judge_order({what, ": next store seen before the lower half of the oldest"}, next, new_next, lower, new_lower));
    void'(judge_order({what, ": next store seen before the oldest"}, next, new_next, lower + 2,
                      {new_upper[15:0], new_lower[31:16]}));

    // A load answered in C2 read both words in one cycle, so new lower
    // bytes with old upper ones show the upper half written later.
    foreach (reads[i]) begin
      crw_op o = reads[i];
      if (o.addr != lower + 2 || !o.done || o.fault || o.t_rsp != o.t_issue + 2) continue;
      if (o.rdata[15:0] === new_lower[31:16] && o.rdata[31:16] === known[upper][15:0])
        count_case("upper half written after the lower half");
      if (o.rdata[15:0] === known[lower][31:16] && o.rdata[31:16] === new_upper[15:0])
        count_case("lower half written after the upper half");
    end
    apply(first);
    apply(second);
    check_bound(what, '{first, second}, fe);
    check_final(what, words);
    reads.delete();
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < 16; n++) round(n);
    expect_cases('{"next store read new", "upper half written after the lower half in the RAM"});
    foreach (cases[k]) crw_log::note($sformatf("case %s: %0d", k, cases[k]));
  endtask
endclass

// ---------------------------------------------------------------- pairs at one bank
// Variants: the second stores of both harts at one otherwise idle bank, in
// the same cycles; the oldest and the second at one bank, with hart 1
// reading the second's word and then the oldest's; a partial second whose
// bank hart 1 and DMA keep busy until after the oldest is written, so its
// fill cannot be ready; partial seconds of both harts at one bank. The write
// cycles are read from the RAM at every edge.
class crw_test_pair_banks extends crw_test_pair;
  localparam int VARIANTS = 4;

  string variant_name[VARIANTS] = '{"seconds of both harts at one bank", "oldest and second at one bank",
                                    "second without its fill", "partial seconds of both harts at one bank"};

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, int v);
    string     what = $sformatf("round %0d: %s", n, variant_name[v]);
    bit [31:0] words[$];
    crw_op     s[2][$];
    crw_op     fe[2];
    bit        both = v inside {0, 3};
    int        hot  = 6;

    for (int k = 0; k < 2; k++) fe[k] = fence(4'b0001, 4'b0001);
    case (v)
      1: begin
        s[0].push_back(fresh_store(CRW_OP_SW, pair_word(n, 3, 0)));
        s[0].push_back(fresh_store(CRW_OP_SW, pair_word(n, 3, 1)));
        s[0].push_back(fresh_store(CRW_OP_SB, pair_word(n, 3, 2) + n % 4));
      end
      2: begin
        s[0].push_back(fresh_store(CRW_OP_SW, pair_word(n, 1, 0)));
        s[0].push_back(fresh_store((n % 2) ? CRW_OP_SH : CRW_OP_SB, pair_word(n, hot, 0) + 2 * (n % 2)));
      end
      default: begin
        for (int k = 0; k < 2; k++) begin
          s[k].push_back(fresh_store(CRW_OP_SW, pair_word(n, 1 + k, k)));
          s[k].push_back(fresh_store((v == 3) ? CRW_OP_SB : CRW_OP_SW, pair_word(n, hot, k) + ((v == 3) ? $urandom_range(0, 3) : 0)));
        end
      end
    endcase
    for (int k = 0; k < 2; k++) foreach (s[k][i]) words.push_back({s[k][i].addr[31:2], 2'b00});
    settle_words(words);

    reads.delete();
    begin
      bit [31:0] values[$];
      for (int k = 0; k < 2; k++) foreach (s[k][i]) values.push_back(written_value({s[k][i].addr[31:2], 2'b00}, s[k][i]));
      watching = 1;
      fork watch_words(words, values); join_none
    end
    if (v == 1) fork reader(1, '{words[1], words[0], words[2], words[1]}); join_none
    if (v == 2) fork
      load_noise(1, hot);
      dma_noise(hot);
    join_none
    env.cycles(3);
    for (int k = 0; k < (both ? 2 : 1); k++) begin
      foreach (s[k][i]) h[k].push(s[k][i]);
      h[k].push(fe[k]);
    end
    for (int k = 0; k < (both ? 2 : 1); k++) h[k].wait_done(fe[k]);
    if (v == 1) begin
      env.cycles(3);
      stop_readers();
    end
    if (v == 2) quiet_noise();
    quiet_all();
    watching = 0;
    step_to(crw_log::now + 1);

    // write cycles in the RAM: one write per bank and cycle, each hart's in program order
    begin
      longint at[$];
      foreach (words[i]) at.push_back(written_at.exists(words[i]) ? written_at[words[i]] : -1);
      crw_log::checks++;
      if (at.min()[0] < 0)
        crw_log::fail({what, ": a word never held its new value"}, 0, 0, "-", words[at.find_first_index(x) with (x < 0)[0]],
                      "every word written", "not written");
      else begin
        int i = 0;
        for (int k = 0; k < 2; k++) for (int j = 0; j < s[k].size(); j++) begin
          if (j > 0) check_op({what, $sformatf(": store %0d of hart %0d written before the one ahead of it", j, k)},
                              s[k][j], at[i] >= at[i - 1], $sformatf("cycle %0d or later", at[i - 1]),
                              $sformatf("cycle %0d", at[i]));
          i++;
        end
        for (int x = 0; x < words.size(); x++)
          for (int y = x + 1; y < words.size(); y++)
            if (words[x][4:2] == words[y][4:2]) begin
              crw_log::checks++;
              if (at[x] == at[y])
                crw_log::fail({what, ": two writes at one bank in one cycle"}, -1, 0, "ram", words[y],
                              $sformatf("0x%08h and 0x%08h in different cycles", words[x], words[y]),
                              $sformatf("both in cycle %0d", at[x]));
            end
      end
    end

    if (v == 1) begin
      bit [31:0] new_first  = written_value(words[0], s[0][0]);
      bit [31:0] new_second = written_value(words[1], s[0][1]);
      if (judge_order({what, ": second seen before the oldest"}, words[1], new_second, words[0], new_first))
        count_case("second read new at the oldest's bank");
    end
    for (int k = 0; k < 2; k++) foreach (s[k][i]) apply(s[k][i]);
    for (int k = 0; k < (both ? 2 : 1); k++) check_bound(what, s[k], fe[k]);
    check_final(what, words);
    count_case(variant_name[v]);
    crw_log::note($sformatf("%s: hart 0 commit c, FENCE c %s%s", what, offset(fe[0].t_issue - s[0][0].t_commit),
                            both ? $sformatf(", hart 1 FENCE c %s", offset(fe[1].t_issue - s[1][0].t_commit)) : ""));
    reads.delete();
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < 4 * VARIANTS; n++) round(n, n % VARIANTS);
    expect_cases('{"second read new at the oldest's bank"});
  endtask
endclass

// ---------------------------------------------------------------- guards and pairs
// Variants:
// * held oldest: hart 1's LR guard holds hart 0's oldest store while the
//   next one is ready at an idle bank; hart 1 reads the next store's word
//   until its SC, and every read before the guard ends must be old;
// * held second: the next store writes the guarded granule and the oldest
//   goes to another bank, so the second is held until hart 1's SC, which
//   succeeds;
// * broken reservation: hart 1 ends its guard with an AMO to another
//   granule and keeps its reservation, hart 0 writes a partial store and a
//   second to the granule, which the RAM must show written in one cycle in
//   some rounds, and hart 1's SC after hart 0's FENCE W must fail;
// * SC at a random cycle around the pair, judged by the reference model,
//   with the words checked against the SC result.
class crw_test_pair_guard extends crw_test_pair;
  localparam int VARIANTS = 4;

  string variant_name[VARIANTS] = '{"held oldest", "held second", "broken reservation", "SC around the pair"};

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, int v);
    string     what   = $sformatf("round %0d: %s", n, variant_name[v]);
    bit [31:0] g0     = pair_word(n, 2);
    bit [31:0] g1     = pair_word(n, 3);
    bit [31:0] other  = pair_word(n, 6);
    bit [31:0] away   = pair_word(n, 4, 2);
    bit [31:0] words[$] = '{g0, g1, other, away};
    crw_op     lr;
    crw_op     sc;
    crw_op     amo;
    crw_op     first;
    crw_op     second;
    crw_op     fe     = fence(4'b0001, 4'b0001);
    longint    held_to;

    settle_words(words);
    case (v)
      0: begin
        first  = fresh_store(CRW_OP_SW, g0);
        second = fresh_store((n % 2) ? CRW_OP_SB : CRW_OP_SW, other + ((n % 2) ? n % 4 : 0));
      end
      1: begin
        first  = fresh_store(CRW_OP_SW, other);
        second = fresh_store((n % 2) ? CRW_OP_SH : CRW_OP_SW, g0);
      end
      default: begin
        first  = fresh_store(CRW_OP_SB, other + n % 4);
        second = fresh_store(CRW_OP_SW, g0);
      end
    endcase

    take_guard(g1, lr);
    if (v >= 2) begin
      amo = atomic_op(CRW_OP_AMOADD, away, 1);
      h[1].exec(amo);
      known[away] = known[away] + 1;
    end

    reads.delete();
    watching = 1;
    fork
      watch_words('{{first.addr[31:2], 2'b00}, {second.addr[31:2], 2'b00}},
                  '{written_value({first.addr[31:2], 2'b00}, first), written_value({second.addr[31:2], 2'b00}, second)});
    join_none
    if (v < 2) fork reader(1, '{(v == 0) ? other : g0}); join_none
    if (v == 3) begin
      sc = atomic_op(CRW_OP_SC, g1, model.fresh_value(g1, 4));
      step_to(crw_log::now + 1 + $urandom_range(0, 6));
      h[0].push(first);
      h[0].push(second);
      h[0].push(fe);
      step_to(crw_log::now + $urandom_range(0, 8));
      h[1].push(sc);
      h[1].wait_done(sc);
    end else begin
      h[0].push(first);
      h[0].push(second);
      h[0].push(fe);
    end
    if (v < 2) begin
      step_to(lr.t_rsp + SC_AT - 2);
      stop_readers();
      sc_at(lr, g1, sc);
      held_to = sc.t_rsp - 2;
      check_value({what, ": SC with the write held"}, 1, sc, 0, sc.rdata);
      foreach (reads[i]) begin
        crw_op o = reads[i];
        if (!o.done || o.fault) continue;
        check_value({what, ": word of the store behind the held one read before the guard ended"}, 1, o,
                    known[o.addr], o.rdata);
      end
      if (v == 0) count_case("next store read while the oldest was held");
    end
    h[0].wait_done(fe);
    if (v == 2) begin
      sc = atomic_op(CRW_OP_SC, g1, model.fresh_value(g1, 4));
      h[1].exec(sc);
      check_value({what, ": SC after the second wrote the granule"}, 1, sc, 1, sc.rdata);
    end
    quiet_all();
    watching = 0;
    step_to(crw_log::now + 1);

    // write cycles in the RAM
    begin
      bit [31:0] w1 = {first.addr[31:2], 2'b00};
      bit [31:0] w2 = {second.addr[31:2], 2'b00};
      crw_log::checks++;
      if (!written_at.exists(w1) || !written_at.exists(w2))
        crw_log::fail({what, ": a store never reached the RAM"}, 0, first.tag, first.name(), w1, "both words written",
                      $sformatf("%0d of 2", written_at.num()));
      else begin
        check_op({what, ": second store written before the oldest"}, second, written_at[w2] >= written_at[w1],
                 $sformatf("cycle %0d or later", written_at[w1]), $sformatf("cycle %0d", written_at[w2]));
        if (v < 2)
          check_op({what, ": held write in the RAM before the guard ended"}, (v == 0) ? first : second,
                   written_at[(v == 0) ? w1 : w2] > held_to, $sformatf("after cycle %0d", held_to),
                   $sformatf("cycle %0d", written_at[(v == 0) ? w1 : w2]));
        if (v >= 2 && written_at[w1] == written_at[w2]) count_case("pair into the reserved granule written in one cycle");
      end
    end
    if (v < 2) check_op({what, ": FENCE W accepted while the write was held"}, fe, fe.t_issue > held_to,
                        $sformatf("after cycle %0d", held_to), $sformatf("cycle %0d", fe.t_issue));
    if (sc.rdata == 0) known[g1] = sc.sdata;
    apply(first);
    apply(second);
    if (v == 3) begin
      count_case(sc.rdata == 0 ? "SC succeeded around the pair" : "SC failed around the pair");
      crw_log::note($sformatf("%s: SC accepted c %s answered %0d, FENCE W c %s", what,
                              offset(sc.t_issue - first.t_issue), sc.rdata, offset(fe.t_issue - first.t_issue)));
    end
    check_final(what, words);
    reads.delete();
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < 6 * VARIANTS; n++) round(n, n % VARIANTS);
    expect_cases('{"next store read while the oldest was held", "SC succeeded around the pair", "SC failed around the pair",
                   "pair into the reserved granule written in one cycle"});
  endtask
endclass

// ---------------------------------------------------------------- injection and a pair
// A hart arms an injection and writes two stores to idle banks back to
// back. With a partial oldest they are written in one cycle, which the RAM
// shows at every edge. The flip must land on the older store's word only.
// The other hart then reads that word, and the record and counters must
// show that read alone.
class crw_test_pair_inject extends crw_test_pair;
  localparam int VARIANTS = 4;

  string variant_name[VARIANTS] = '{"partial oldest, whole second", "partial oldest, partial second",
                                    "two whole words", "two bits, partial oldest"};

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, int v);
    int        hart   = n % 2;
    int        other  = 1 - hart;
    string     what   = $sformatf("round %0d, hart %0d: %s", n, hart, variant_name[v]);
    int        bank_a = n % BANKS;
    int        bank_b = (n + 3 + v) % BANKS;
    bit [31:0] wa     = pair_word(n, bank_a);
    bit [31:0] wb     = pair_word(n, bank_b, 1);
    int        a      = $urandom_range(0, 38);
    int        b      = $urandom_range(0, 38);
    bit        dbl    = v == 3;
    bit [38:0] m;
    bit [31:0] arm;
    bit [6:0]  syn;
    crw_op     first;
    crw_op     second;
    crw_op     fe     = fence(4'b0001, 4'b0001);
    crw_op     rd;

    while (dbl && b == a) b = $urandom_range(0, 38);
    m   = dbl ? flip_mask(a, b) : flip_mask(a);
    arm = INJ_ARM | 32'(a) | (32'(b) << 8) | (dbl ? INJ_DOUBLE : 0);
    syn = crw_ecc_code::mask_syndrome(m);
    settle_words('{wa, wb});
    first  = (v == 2) ? fresh_store(CRW_OP_SW, wa) : fresh_store(CRW_OP_SB, wa + $urandom_range(0, 3));
    second = (v == 1) ? fresh_store(CRW_OP_SH, wb + 2 * $urandom_range(0, 1)) : fresh_store(CRW_OP_SW, wb);

    clear_errors(hart);
    csr_wr(hart, CRW_CSR_ECCINJ, arm);
    step_to(crw_log::now + 2);
    watching = 1;
    fork watch_words('{wa, wb}, '{written_value(wa, first), written_value(wb, second)}); join_none
    h[hart].push(first);
    h[hart].push(second);
    h[hart].push(fe);
    h[hart].wait_done(fe);
    quiet_cycles(4);
    watching = 0;
    step_to(crw_log::now + 1);
    if (written_at.exists(wa) && written_at.exists(wb) && written_at[wa] == written_at[wb])
      count_case("pair written in one cycle with the injection armed");

    apply(first);
    apply(second);
    expect_cw({what, ": older store's word"}, wa, crw_ecc_code::encode(known[wa]) ^ m);
    expect_clean({what, ": second store's word"}, wb, known[wb]);
    csr_expect(hart, CRW_CSR_ECCINJ, INJ_ARM | INJ_DONE, INJ_DONE, {what, ": eccinj after the pair"});

    rd = ld(CRW_OP_LW, wa);
    h[other].exec(rd);
    if (crw_ecc_code::kind(syn) == CRW_ECC_UE) check_fault({what, ": load of the older store's word"}, rd, 1, CRW_CAUSE_LD_ACC);
    else check_value({what, ": load of the older store's word"}, other, rd, known[wa], rd.rdata);
    quiet_cycles(4);
    if (crw_ecc_code::kind(syn) == CRW_ECC_UE) check_errors(hart, what, rec_of(1, 0, other, syn), wa, 0, 1);
    else if (syn != 0) check_errors(hart, what, rec_of(0, 0, other, syn), wa, 1, 0);
    csr_wr(hart, CRW_CSR_ECCINJ, 0);
    repair(wa);
    check_final(what, '{wa, wb});
    count_case(variant_name[v]);
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < 4 * VARIANTS; n++) round(n, n % VARIANTS);
    expect_cases('{"pair written in one cycle with the injection armed"});
  endtask
endclass

// ---------------------------------------------------------------- store over a 64-bit boundary and the next store
// Hart 0 writes a word over a 64-bit boundary (bytes 6 to 9 of a row, at
// banks 1 and 2) and then a store at bank 5. The lower write comes first,
// and the next store follows both halves. DMA writes at bank 1 in every
// second round, so the lower half may wait. Hart 1 reads the three words in
// turn, and the write cycles are read from the RAM at every edge.
class crw_test_pair_split extends crw_test_pair;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n);
    bit [31:0] lower = pair_word(n, 1);
    bit [31:0] upper = pair_word(n, 2);
    bit [31:0] next  = pair_word(n, 5);
    bit [31:0] words[$] = '{lower, upper, next};
    bit [31:0] order[$];
    string     what  = $sformatf("round %0d", n);
    crw_op     split = fresh_store((n % 3 == 1) ? CRW_OP_SH : CRW_OP_SW, lower + ((n % 3 == 1) ? 3 : 2));
    crw_op     second = fresh_store((n % 4 == 3) ? CRW_OP_SB : CRW_OP_SW, next + ((n % 4 == 3) ? 1 : 0));
    crw_op     fe    = fence(4'b0001, 4'b0001);
    bit [31:0] new_lower;
    bit [31:0] new_upper;
    bit [31:0] new_next;

    settle_words(words);
    if (n % 2) order = '{next, upper, lower};
    else order = '{upper, lower, next, lower};
    new_lower = written_value(lower, split);
    new_upper = written_value(upper, split);
    new_next  = written_value(next, second);
    reads.delete();
    watching = 1;
    fork
      reader(1, order);
      watch_words('{lower, upper, next}, '{new_lower, new_upper, new_next});
    join_none
    if (n % 2) fork dma_noise(1); join_none
    env.cycles(2 + n % 3);
    h[0].push(split);
    h[0].push(second);
    h[0].push(fe);
    h[0].wait_done(fe);
    env.cycles(4);
    watching = 0;
    stop_readers();
    quiet_noise();

    // write cycles in the RAM
    if (written_at.num() == 3) begin
      check_op({what, ": upper write of the split store before its lower write"}, split,
               written_at[upper] >= written_at[lower], $sformatf("cycle %0d or later", written_at[lower]),
               $sformatf("cycle %0d", written_at[upper]));
      check_op({what, ": next store written before the upper write"}, second, written_at[next] >= written_at[upper],
               $sformatf("cycle %0d or later", written_at[upper]), $sformatf("cycle %0d", written_at[next]));
      if (written_at[next] == written_at[upper]) count_case("next store written with the upper write");
    end else begin
      crw_log::checks++;
      crw_log::fail({what, ": a word never held its new value"}, 0, split.tag, split.name(), lower,
                    "lower, upper and next words written", $sformatf("%0d of 3", written_at.num()));
    end

    if (judge_order({what, ": upper write seen before the lower one"}, upper, new_upper, lower, new_lower))
      count_case("upper half read new");
    if (judge_order({what, ": next store seen before the upper write"}, next, new_next, upper, new_upper))
      count_case("next store read new");
    void'(judge_order({what, ": next store seen before the lower write"}, next, new_next, lower, new_lower));
    apply(split);
    apply(second);
    check_bound(what, '{split, split, second}, fe);
    check_final(what, words);
    reads.delete();
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < 12; n++) round(n);
    expect_cases('{"upper half read new", "next store read new"});
    if (cases.exists("next store written with the upper write"))
      crw_log::note($sformatf("next store written with the upper write in %0d rounds",
                              cases["next store written with the upper write"]));
  endtask
endclass

// ---------------------------------------------------------------- squashed store after its fill
// Hart 1's guard holds hart 0's oldest store, and a partial store behind it
// at an idle bank, uncommitted, is squashed some cycles after acceptance, by
// when it may have taken its fill. Its word holds a planted CE, which that
// fill finds. The squashed store is not issued again. Later stores of the
// hart go to other words, one of them in the same bank. The squashed word
// must keep its data, and the CE count, read before any other read of that
// word, shows whether the fill was made. At an idle bank behind a held
// oldest store the fill must be made in some round.
class crw_test_pair_squash_fill extends crw_test_pair;
  int fills_seen;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n);
    bit [31:0] g      = pair_word(n, 2);
    bit [31:0] lr_w   = pair_word(n, 3);
    bit [31:0] x      = pair_word(n, 6);
    bit [31:0] y      = pair_word(n, 6, 1);
    bit [31:0] z      = pair_word(n, 4);
    bit [31:0] words[$] = '{g, lr_w, x, y, z};
    string     what   = $sformatf("round %0d", n);
    crw_op     oldest = fresh_store(CRW_OP_SW, g);
    crw_op     dead   = fresh_store((n % 2) ? CRW_OP_SH : CRW_OP_SB, x + ((n % 2) ? 2 * (n / 2 % 2) : n % 4));
    crw_op     later[$];
    crw_op     fe     = fence(4'b0001, 4'b0001);
    crw_op     lr;
    crw_op     sc;
    bit [38:0] planted;
    bit [31:0] cnt;
    bit        removed = 0;

    settle_words(words);
    later.push_back(fresh_store(CRW_OP_SB, y + n % 4));
    later.push_back(fresh_store(CRW_OP_SW, z));
    plant(x, $urandom_range(0, 38), -1, planted);
    clear_errors(0);
    take_guard(lr_w, lr);

    dead.commit_delay = 40;
    dead.squash_at    = 4 + n % 4;
    h[0].push(oldest);
    h[0].push(dead);
    wait_issued(dead);
    step_to(dead.t_issue + dead.squash_at);
    for (int i = h[0].prog.size() - 1; i >= 0; i--) begin
      if (h[0].prog[i] == dead) begin
        h[0].prog.delete(i);
        removed = 1;
      end
    end
    check_op({what, ": partial store squashed before its commit"}, dead, removed && !dead.committed, "squashed",
             $sformatf("committed %0d", dead.committed));
    dead.done   = 1;
    dead.killed = 1;
    foreach (later[i]) h[0].push(later[i]);
    h[0].push(fe);
    sc_at(lr, lr_w, sc);
    check_value({what, ": SC with the oldest store held"}, 1, sc, 0, sc.rdata);
    known[lr_w] = sc.sdata;
    h[0].wait_done(fe);
    quiet_cycles(4);

    csr_rd(0, CRW_CSR_ECCCNT, cnt);
    crw_log::checks++;
    if (cnt[31:16] != 0 || cnt[15:0] > 1)
      crw_log::fail({what, ": error counters after the squashed store"}, 0, dead.tag, dead.name(), x,
                    "CE 0 or 1, UE 0", $sformatf("CE %0d UE %0d", cnt[15:0], cnt[31:16]));
    if (cnt[15:0] == 1) begin
      fills_seen++;
      check_errors(0, {what, ": fill of the squashed store"}, rec_of(0, 0, 0, crw_ecc_code::syndrome(planted)), x, 1, 0);
    end
    begin
      bit [38:0] cw = cw_read(x);
      crw_log::checks++;
      if (cw !== planted && cw !== crw_ecc_code::encode(known[x]))
        crw_log::fail({what, ": word of the squashed store"}, -1, 0, "ram", x,
                      $sformatf("0x%010h as planted or written back", planted), $sformatf("0x%010h", cw));
    end
    apply(oldest);
    foreach (later[i]) apply(later[i]);
    check_final(what, '{g, lr_w, y, z});
    check_final(what, '{x}, 0);
    repair(x);
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < 8; n++) round(n);
    crw_log::note($sformatf("fill of the squashed store counted in %0d of 8 rounds", fills_seen));
    expect_true(fills_seen > 0, "no fill of a squashed store counted, although its bank was idle behind a held oldest", 0,
                0, "one or more rounds", "none");
  endtask
endclass

// ---------------------------------------------------------------- faulting split store over a CE
// Hart 0's PMP allows U-mode writes to the word at 0x81FC and to a region at
// 0x8400, and denies 0x8200. A U-mode SW to 0x81FE faults (cause 7) and
// must change no ECC state, although a CE is planted at 0x81FC and the
// store waits behind a held U-mode store in some rounds. ecc_irq is enabled
// for both kinds, so it must stay low too.
class crw_test_pair_fault_fill extends crw_test_pair;
  localparam bit [31:0] SPLIT  = 32'h0000_81FE;
  localparam bit [31:0] LOW    = 32'h0000_81FC;
  localparam bit [31:0] HIGH   = 32'h0000_8200;
  localparam bit [31:0] REGION = 32'h0000_8400;

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] napot(bit [31:0] base, int bytes);
    return (base >> 2) | ((bytes >> 3) - 1);
  endfunction

  task automatic round(int n);
    bit        held   = n % 2 == 0;
    string     what   = $sformatf("round %0d, %s", n, held ? "behind a held store" : "oldest of the hart");
    bit [31:0] head_w = REGION + 32'h10 + 32'h40 * n;
    bit [31:0] lr_w   = head_w + 4;
    bit [31:0] tail_w = REGION + 32'h20 + 32'h40 * n;
    crw_op     head   = user(fresh_store(CRW_OP_SW, head_w));
    crw_op     bad    = user(st(CRW_OP_SW, SPLIT, $urandom()));
    crw_op     tail   = user(fresh_store(CRW_OP_SW, tail_w));
    crw_op     fe     = fence(4'b0001, 4'b0001);
    crw_op     lr;
    crw_op     sc;
    bit [38:0] planted;
    longint    from;

    settle_words('{head_w, lr_w, tail_w});
    env.bd_write_word(LOW, known[LOW]);
    plant(LOW, $urandom_range(0, 38), -1, planted);
    clear_errors(0);
    from = crw_log::now;
    bad.commit_delay = 2;
    if (held) begin
      take_guard(lr_w, lr);
      h[0].push(head);
    end
    h[0].push(bad);
    h[0].push(tail);
    h[0].push(fe);
    h[0].wait_done(bad);
    check_fault({what, ": split store denied in its upper word"}, bad, 1, CRW_CAUSE_ST_ACC);
    if (held) begin
      sc_at(lr, lr_w, sc);
      check_value({what, ": SC with the oldest store held"}, 1, sc, 0, sc.rdata);
      known[lr_w] = sc.sdata;
    end
    h[0].wait_done(fe);
    quiet_cycles(6);

    check_errors(0, {what, ": faulting store"}, 0, 0, 0, 0);
    for (longint c = from + 3; c < crw_log::now; c++) begin
      crw_log::checks++;
      if (irq_at(c) !== 1'b0) begin
        crw_log::fail({what, ": ecc_irq after the faulting store"}, -1, bad.tag, bad.name(), SPLIT, "0",
                      $sformatf("%b in cycle %0d", irq_at(c), c));
        break;
      end
    end
    expect_cw({what, ": planted word below the faulting store"}, LOW, planted);
    expect_clean({what, ": word above the faulting store"}, HIGH, known[HIGH]);
    if (held) apply(head);
    apply(tail);
    if (held) check_final(what, '{head_w, lr_w, tail_w});
    else check_final(what, '{tail_w});
    env.bd_write_word(LOW, known[LOW]);
    count_case(held ? "faulting store behind a held one" : "faulting store as the oldest");
  endtask

  virtual task body();
    setup_harts();
    settle_words('{LOW, HIGH});
    csr_wr(0, CRW_CSR_ECCCTL, CTL_CEIE | CTL_UEIE);
    h[0].csr_write(CRW_CSR_PMPADDR0, LOW >> 2);
    h[0].csr_write(CRW_CSR_PMPADDR0 + 1, napot(REGION, 1024));
    h[0].csr_write(CRW_CSR_PMPCFG0, 32'h0000_1b13);
    for (int n = 0; n < 8; n++) round(n);
    csr_wr(0, CRW_CSR_ECCCTL, 0);
  endtask
endclass

// ---------------------------------------------------------------- reset in a stream of pairs
// Both harts write streams of stores of every width to their own words while
// DMA writes elsewhere, and reset is asserted in the middle of the streams.
// Every word that no store of the round could reach must keep its codeword,
// every byte of the written words must hold its old value or the value of a
// store that wrote it, and an access of each hart presented in the first
// cycle after reset must be accepted in the third and carried out.
class crw_test_pair_reset extends crw_test_pair;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n);
    bit [31:0] area   = PAIR_AREA + 32'h3000 + 32'h200 * n;
    string     what   = $sformatf("round %0d", n);
    bit [31:0] words[$];
    bit [38:0] kept[bit [31:0]];
    bit [7:0]  allowed[bit [31:0]][$];
    bit        target[bit [31:0]];
    crw_op     s[2][$];
    crw_op     first_load;
    crw_op     first_store;
    bit [31:0] probe  = area + 32'h1f0;
    bit [31:0] marker = area + 32'h1f4;
    int        delay  = 6 + $urandom_range(0, 18);

    for (int i = 0; i < 128; i++) words.push_back(area + 4 * i);
    settle_words(words);
    foreach (words[i]) kept[words[i]] = cw_read(words[i]);

    // two rows per hart
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 24; i++) begin
        bit [4:0]  ops[3] = '{CRW_OP_SB, CRW_OP_SH, CRW_OP_SW};
        bit [4:0]  op     = ops[$urandom_range(0, 2)];
        int        size   = crw_size(op);
        bit [31:0] a      = area + 64 * k + ($urandom_range(0, 63 - 4) & ~(size - 1));
        crw_op     o      = mk(op, a, model.fresh_value(a, size));
        o.data_delay   = 0;
        o.commit_delay = 0;
        s[k].push_back(o);
        for (int b = 0; b < size; b++) begin
          bit [31:0] w = {a[31:2] + 30'((a[1:0] + b) >> 2), 2'b00};
          target[w] = 1;
        end
      end
    end
    foreach (target[w]) for (int b = 0; b < 4; b++) allowed[w + b].push_back(known[w][8*b +: 8]);
    for (int k = 0; k < 2; k++) foreach (s[k][i]) for (int b = 0; b < crw_size(s[k][i].op); b++)
      allowed[s[k][i].addr + b].push_back(s[k][i].sdata[8*b +: 8]);

    fork dma_noise(7); join_none
    for (int k = 0; k < 2; k++) foreach (s[k][i]) h[k].push(s[k][i]);
    env.cycles(delay);
    crw_reset_ctl::hold = 4;
    crw_reset_ctl::assert_req = 1;
    while (!env.in_reset) env.cycles(1);
    stop_noise = 1;
    first_load  = ld(CRW_OP_LW, probe);
    first_store = fresh_store(CRW_OP_SW, marker);
    h[0].push(first_load);
    h[1].push(first_store);
    while (env.in_reset) env.cycles(1);
    h[0].wait_done(first_load);
    drain(1);
    quiet_all();
    stop_noise = 0;

    check_value({what, ": load presented in the first cycle after reset"}, 0, first_load, known[probe], first_load.rdata);
    check_op({what, ": load presented in the first cycle after reset"}, first_load, h[0].first_accept_wait == 3,
             "accepted in the third cycle after reset", $sformatf("accepted %0d cycles after reset", h[0].first_accept_wait));
    check_op({what, ": store presented in the first cycle after reset"}, first_store, h[1].first_accept_wait == 3,
             "accepted in the third cycle after reset", $sformatf("accepted %0d cycles after reset", h[1].first_accept_wait));
    known[marker] = first_store.sdata;

    foreach (words[i]) begin
      bit [31:0] w  = words[i];
      bit [38:0] cw = cw_read(w);
      if (w == marker) continue;
      if (!target.exists(w)) begin
        crw_log::checks++;
        if (cw !== kept[w])
          crw_log::fail({what, ": word no store reached changed by reset"}, -1, 0, "ram", w,
                        $sformatf("0x%010h", kept[w]), $sformatf("0x%010h", cw));
        continue;
      end
      crw_log::checks++;
      if (crw_ecc_code::syndrome(cw) != 0)
        crw_log::fail({what, ": written word left without a clean codeword"}, -1, 0, "ram", w, "syndrome 0",
                      $sformatf("0x%010h", cw));
      for (int b = 0; b < 4; b++) begin
        bit [7:0] v = cw[8*b +: 8];
        bit       ok = 0;
        foreach (allowed[w + b][k]) if (allowed[w + b][k] == v) ok = 1;
        crw_log::checks++;
        if (!ok)
          crw_log::fail({what, ": byte written by no store"}, -1, 0, "ram", w + b, "old value or a stored byte",
                        $sformatf("0x%02h", v));
      end
      known[w] = crw_ecc_code::correct(cw);
    end
    check_final(what, '{probe, marker});
    crw_log::note($sformatf("%s: reset %0d cycles after the streams started", what, delay));
  endtask

  virtual task body();
    setup_harts();
    for (int n = 0; n < 6; n++) round(n);
  endtask
endclass

// ---------------------------------------------------------------- pair write cycle
// Hart 0 writes two to four stores to idle banks, committed in consecutive
// cycles, and a FENCE W, which is accepted in the cycle after the last write
// grant. The write and fill cycle of every word is planned from the
// acceptance and commit cycles by the drain plan of the reference model and
// read back from the RAM at every edge and, for fills, from ecccnt, which
// counts a CE planted in a partial word three cycles after its fill. The
// rounds cover a partial oldest with a whole or partial second, a second at
// the oldest's bank, a second over two words or over a 64-bit boundary, two
// whole stores, a third store behind a pair, two stores to one word with and
// without a later store at that bank, and the seconds of both harts at one
// bank.
//
// Two byte stores to one word share the older one's fill. The later one
// takes no register while the older one, the oldest store included, needs
// or holds that fill, and a later store at the bank that holds a register
// waits for it. Behind a whole oldest store the first byte store is written
// in the cycle in which the second one commits, so the second does not
// merge and takes its own fill once the first has left.
class crw_test_pair_timing extends crw_test_pair;
  localparam int VARIANTS = 10;

  string variant_name[VARIANTS] = '{"partial oldest, whole second", "partial oldest, partial second",
                                    "second at the oldest's bank", "second over two words",
                                    "two whole stores", "third store behind a pair",
                                    "second over a 64-bit boundary", "two stores to one word",
                                    "two stores to one word, a third at its bank",
                                    "whole oldest, two stores to one word, a fourth at its bank"};
  int     paired;
  int     crossed;

  function new(crw_env env);
    super.new(env);
  endfunction

  function crw_drain_plan plan_of(crw_op s[$]);
    crw_drain_plan p = new();
    foreach (s[i]) void'(p.add(s[i].addr, crw_size(s[i].op), s[i].t_issue, s[i].t_commit));
    p.run();
    return p;
  endfunction

  // Words of the stores, each once, and the value each one ends with
  function void words_of(crw_op s[$], ref bit [31:0] words[$]);
    crw_drain_plan p = new();
    foreach (s[i]) void'(p.add(s[i].addr, crw_size(s[i].op), 0, 0));
    foreach (p.stores[i]) foreach (p.stores[i].words[k]) begin
      bit [31:0] w = p.stores[i].words[k].addr;
      if (!(w inside {words})) words.push_back(w);
    end
  endfunction

  // Every value each word of the stores takes, with the cycle in which the
  // RAM first holds it
  longint value_at[bit [31:0]][bit [31:0]];

  task automatic watch(crw_op s[$]);
    bit [31:0] words[$];
    words_of(s, words);
    value_at.delete();
    while (watching) begin
      @(h[0].vif.cb);
      #0.5;
      foreach (words[i]) begin
        bit [31:0] v = crw_ecc_code::correct(cw_read(words[i]));
        if (!value_at.exists(words[i]) || !value_at[words[i]].exists(v)) value_at[words[i]][v] = crw_log::now;
      end
    end
  endtask

  // Cycle in which the RAM first holds a planned write. Stores merged into
  // one write share its word, and a word written apart by two stores holds
  // after each write the bytes of every store up to the last one in it.
  function longint seen_write(crw_op s[$], crw_drain_plan p, crw_drain_word x);
    bit [31:0] v    = known[x.addr];
    int        upto = -1;
    foreach (p.stores[i]) foreach (p.stores[i].words[k]) if (p.stores[i].words[k] == x) upto = i;
    for (int i = 0; i <= upto; i++)
      for (int j = 0; j < crw_size(s[i].op); j++) begin
        bit [31:0] a = s[i].addr + j;
        if ({a[31:2], 2'b00} == x.addr) v[8*a[1:0] +: 8] = s[i].sdata[8*j +: 8];
      end
    if (!value_at.exists(x.addr) || !value_at[x.addr].exists(v)) return -1;
    return value_at[x.addr][v];
  endfunction

  // A write stores a fresh codeword, so only fills before the first write
  // of their word find its CE
  function bit finds_ce(crw_drain_plan p, int f);
    foreach (p.stores[i]) foreach (p.stores[i].words[k]) begin
      crw_drain_word x = p.stores[i].words[k];
      if (x.addr == p.fill_addr[f] && x.write >= 0 && x.write < p.fill_at[f]) return 0;
    end
    return 1;
  endfunction

  function longint last_write(crw_drain_plan p);
    longint m = -1;
    foreach (p.stores[i]) if (p.stores[i].last_write() > m) m = p.stores[i].last_write();
    return m;
  endfunction

  function string plan_text(crw_op s[$], crw_drain_plan p);
    string text = "";
    foreach (p.stores[i]) foreach (p.stores[i].words[k]) begin
      crw_drain_word x = p.stores[i].words[k];
      text = {text, $sformatf(" S%0d %s 0x%04h C0 %0d commit %0d bank %0d fill %0d planned %0d written %0d%s;", i,
                              s[i].name(), x.addr[15:0], s[i].t_issue, s[i].t_commit, x.bank, x.fill, x.write,
                              seen_write(s, p, x), x.second ? " (second)" : "")};
    end
    return text;
  endfunction

  // Every word written in its planned cycle, and the FENCE W in the cycle
  // after the last write grant of the plan
  function void judge(string what, int hart, crw_op s[$], crw_drain_plan p, crw_op fe);
    longint last = last_write(p);
    if (!p.finished)
      crw_log::fail({what, ": drain plan"}, hart, s[0].tag, s[0].name(), s[0].addr, "every store planned",
                    $sformatf("not finished within %0d cycles", crw_drain_plan::LIMIT));
    if (p.undecided > 0)
      crw_log::fail({what, ": drain plan"}, hart, s[0].tag, s[0].name(), s[0].addr, "one register for every new holder",
                    $sformatf("%0d choices left open", p.undecided));
    foreach (p.stores[i]) foreach (p.stores[i].words[k]) begin
      crw_drain_word x    = p.stores[i].words[k];
      longint        seen = seen_write(s, p, x);
      check_op({what, $sformatf(": write of S%0d of hart %0d at bank %0d", i, hart, x.bank)}, s[i],
               seen == x.write, $sformatf("cycle %0d (commit %0d)", x.write, s[i].t_commit),
               (seen < 0) ? "not written" : $sformatf("cycle %0d", seen));
    end
    check_op({what, $sformatf(": FENCE W of hart %0d in the cycle after the last write of the plan", hart)}, fe,
             last >= 0 && fe.t_issue == last + 1, $sformatf("cycle %0d", last + 1), $sformatf("cycle %0d", fe.t_issue));
    crw_log::note($sformatf("%s: hart %0d%s FENCE %0d", what, hart, plan_text(s, p), fe.t_issue));
  endfunction

  task automatic round(int n, int v);
    string         what = $sformatf("round %0d: %s", n, variant_name[v]);
    int            mode = (n / VARIANTS) % 3;
    int            pool[$];
    int            a;
    int            b;
    int            c;
    bit [31:0]     words[$];
    bit            planted[bit [31:0]];
    crw_op         s[$];
    crw_op         fe   = fence(4'b0001, 4'b0001);
    crw_drain_plan p;
    crw_csr_trace  cnt_tr = new();
    int            fails;

    for (int k = 0; k < BANKS; k++) pool.push_back(k);
    pool.shuffle();
    a = pool[0];
    b = pool[1];
    c = pool[2];
    case (v)
      0: s = '{fresh_store(CRW_OP_SB, pair_word(n, a) + n % 4), fresh_store(CRW_OP_SW, pair_word(n, b))};
      1: s = '{fresh_store(CRW_OP_SH, pair_word(n, a) + 2 * (n % 2)), fresh_store(CRW_OP_SB, pair_word(n, b) + 3 - n % 4)};
      2: s = '{fresh_store(CRW_OP_SB, pair_word(n, a) + n % 4), fresh_store(CRW_OP_SW, pair_word(n, a, 1))};
      3: begin
        int even = 2 * $urandom_range(0, 3);
        if (a / 2 == even / 2) a = (a + 2) % BANKS;
        s = '{fresh_store(CRW_OP_SB, pair_word(n, a) + n % 4), fresh_store(CRW_OP_SW, pair_word(n, even) + 1 + n % 3)};
      end
      4: s = '{fresh_store(CRW_OP_SW, pair_word(n, a)), fresh_store(CRW_OP_SW, pair_word(n, b))};
      5: s = '{fresh_store(CRW_OP_SB, pair_word(n, a) + n % 4), fresh_store(CRW_OP_SW, pair_word(n, b)),
               fresh_store(CRW_OP_SW, pair_word(n, c))};
      6: begin
        int odd = 2 * $urandom_range(0, 3) + 1;
        while (a == odd || a == (odd + 1) % BANKS) a = (a + 3) % BANKS;
        s = '{fresh_store(CRW_OP_SB, pair_word(n, a) + n % 4), fresh_store(CRW_OP_SW, pair_word(n, odd) + 1 + n % 3)};
      end
      default: begin
        int first = $urandom_range(0, 3);
        int other = (first + $urandom_range(1, 3)) % 4;
        if (v == 9) s.push_back(fresh_store(CRW_OP_SW, pair_word(n, c)));
        s.push_back(fresh_store(CRW_OP_SB, pair_word(n, a) + first));
        s.push_back(fresh_store(CRW_OP_SB, pair_word(n, a) + other));
        if (v != 7) s.push_back(fresh_store(CRW_OP_SB, pair_word(n, a, 1) + $urandom_range(0, 3)));
      end
    endcase
    words_of(s, words);
    settle_words(words);
    quiet_cycles(4);

    // A CE in partial words shows each fill in ecccnt three cycles later.
    // The rounds plant in every partial word, in the oldest store's only or
    // in the later stores' only, so an early fill can be told apart.
    begin
      crw_drain_plan shape = new();
      foreach (s[i]) void'(shape.add(s[i].addr, crw_size(s[i].op), 0, 0));
      foreach (shape.stores[i]) foreach (shape.stores[i].words[k]) begin
        crw_drain_word x = shape.stores[i].words[k];
        bit [38:0]     cw;
        if (x.mask == 4'hf || (mode == 1 && i > 0) || (mode == 2 && i == 0) || planted.exists(x.addr)) continue;
        plant(x.addr, $urandom_range(0, 38), -1, cw);
        planted[x.addr] = 1;
      end
    end
    clear_errors(0);
    fork poll(1, CRW_CSR_ECCCNT, cnt_tr); join_none
    step_to(crw_log::now + 2);

    watching = 1;
    fork watch(s); join_none
    foreach (s[i]) h[0].push(s[i]);
    h[0].push(fe);
    h[0].wait_done(fe);
    quiet_all();
    watching = 0;
    step_to(crw_log::now + 4);
    stop_poll(cnt_tr);

    p = plan_of(s);
    count_plan(p);
    fails = 0;
    for (longint q = cnt_tr.first; q < cnt_tr.last; q++) begin
      int want = 0;
      if (!cnt_tr.has(q)) continue;
      foreach (p.fill_at[f]) if (planted.exists(p.fill_addr[f]) && p.fill_at[f] <= q - 3 && finds_ce(p, f)) want++;
      crw_log::checks++;
      if (cnt_tr.value[q][15:0] != want && fails++ == 0)
        crw_log::fail({what, $sformatf(": fills counted by ecccnt against the planned fill cycles, CEs in %s",
                                       (mode == 0) ? "every partial word" :
                                       ((mode == 1) ? "the oldest store" : "the later stores"))},
                      0, s[0].tag, "csrr", s[0].addr, $sformatf("%0d CEs by the request of cycle %0d", want, q),
                      $sformatf("%0d, %0d first read in cycle %0d", cnt_tr.value[q][15:0], want,
                                count_reached(cnt_tr, 32'hffff, 0, want)));
    end
    if (p.seconds > 0) paired++;
    if (v == 6 && p.stores[1].words.size() == 2 && p.stores[1].words[0].write != p.stores[1].words[1].write) crossed++;
    judge(what, 0, s, p, fe);
    foreach (s[i]) apply(s[i]);
    check_final(what, words);
  endtask

  // Seconds of both harts at one bank in the same cycle. The words are
  // written last by hart 0 before the round, so hart 1 has the highest
  // priority at that bank, and a pair write leaves the order unchanged.
  // Hart 1's plan therefore stands alone, and hart 0's second stays off the
  // bank in every cycle in which hart 1 requests it.
  task automatic both_round(int n);
    string         what = $sformatf("round %0d: seconds of both harts at one bank", n);
    int            pool[$];
    crw_op         s[2][$];
    crw_op         fe[2];
    crw_drain_plan p[2];
    bit [31:0]     words[$];
    longint        grant[longint][int];

    for (int k = 0; k < BANKS; k++) pool.push_back(k);
    do pool.shuffle(); while (pool[2] / 2 == pool[0] / 2 || pool[2] / 2 == pool[1] / 2);
    for (int k = 0; k < 2; k++) begin
      fe[k] = fence(4'b0001, 4'b0001);
      s[k].push_back(fresh_store(CRW_OP_SB, pair_word(n, pool[k]) + $urandom_range(0, 3)));
      s[k].push_back(fresh_store(CRW_OP_SW, pair_word(n, pool[2], k)));
      words.push_back(pair_word(n, pool[k]));
    end
    words.push_back(pair_word(n, pool[2], 0));
    words.push_back(pair_word(n, pool[2], 1));
    settle_words(words);
    quiet_cycles(4);

    watching = 1;
    fork watch({s[0], s[1]}); join_none
    for (int k = 0; k < 2; k++) begin
      foreach (s[k][i]) h[k].push(s[k][i]);
      h[k].push(fe[k]);
    end
    for (int k = 0; k < 2; k++) h[k].wait_done(fe[k]);
    quiet_all();
    watching = 0;
    step_to(crw_log::now + 1);

    p[1] = plan_of(s[1]);
    p[0] = new();
    foreach (s[0][i]) void'(p[0].add(s[0][i].addr, crw_size(s[0][i].op), s[0][i].t_issue, s[0][i].t_commit));
    foreach (p[1].stores[i]) foreach (p[1].stores[i].words[k]) begin
      crw_drain_word x = p[1].stores[i].words[k];
      if (x.write >= 0) p[0].busy[x.write][x.bank] = 1;
      if (x.fill >= 0) p[0].busy[x.fill][x.bank] = 1;
    end
    p[0].run();
    count_plan(p[0]);
    count_plan(p[1]);

    // The plans hold for idle banks only, so two grants planned at one bank
    // and cycle mean the arbitration between the harts decides them.
    for (int k = 0; k < 2; k++)
      foreach (p[k].stores[i]) foreach (p[k].stores[i].words[j]) begin
        crw_drain_word x = p[k].stores[i].words[j];
        longint        at[$] = '{x.fill, x.write};
        foreach (at[m]) begin
          if (at[m] < 0) continue;
          crw_log::checks++;
          if (grant.exists(at[m]) && grant[at[m]].exists(x.bank) && grant[at[m]][x.bank] != k)
            crw_log::fail({what, ": both harts planned at one bank in one cycle"}, k, s[k][i].tag, s[k][i].name(),
                          x.addr, "plans apart", $sformatf("bank %0d in cycle %0d", x.bank, at[m]));
          grant[at[m]][x.bank] = k;
        end
      end
    if (!p[1].stores[1].words[0].second || p[0].stores[0].last_write() != p[1].stores[1].words[0].write)
      count_case("seconds of both harts not planned for one cycle");

    for (int k = 0; k < 2; k++) begin
      judge(what, k, s[k], p[k], fe[k]);
      foreach (s[k][i]) apply(s[k][i]);
    end
    crw_log::note($sformatf("%s: bank %0d, hart 0 commits %0d %0d FENCE %0d, hart 1 commits %0d %0d FENCE %0d", what,
                            pool[2], s[0][0].t_commit, s[0][1].t_commit, fe[0].t_issue, s[1][0].t_commit,
                            s[1][1].t_commit, fe[1].t_issue));
    check_final(what, words);
  endtask

  virtual task body();
    setup_harts();
    h[0].same_cycle_pct = 100;
    h[1].same_cycle_pct = 100;
    for (int n = 0; n < 4 * VARIANTS; n++) round(n, n % VARIANTS);
    for (int n = 4 * VARIANTS; n < 5 * VARIANTS; n++) both_round(n);
    expect_true(paired > 0, "no round planned with a pair write", 0, 0, "one or more", "none");
    expect_true(crossed > 0, "no store over a 64-bit boundary written in two cycles", 0, 0, "one or more", "none");
    note_plan_cases();
    expect_true(plan_case_count[1] > 0, "no plan with an older word waiting for a register", 0, 0, "one or more", "none");
    expect_true(plan_case_count[3] > 0, "no plan with a word waiting for an older store of its word", 0, 0, "one or more",
                "none");
    expect_true(plan_case_count[4] > 0, "no plan with a word merged into an older store's word", 0, 0, "one or more",
                "none");
    crw_log::note($sformatf("%0d rounds planned with a pair write", paired));
    if (cases.exists("seconds of both harts not planned for one cycle"))
      crw_log::note($sformatf("%0d rounds of both harts without seconds in one cycle",
                              cases["seconds of both harts not planned for one cycle"]));
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_pair(string name, crw_env env);
  case (name)
    "pair_merge":       begin crw_test_pair_merge t = new(env);       return t; end
    "pair_int8":        begin crw_test_pair_int8 t = new(env);        return t; end
    "pair_lost_half":   begin crw_test_pair_lost_half t = new(env);   return t; end
    "pair_banks":       begin crw_test_pair_banks t = new(env);       return t; end
    "pair_guard":       begin crw_test_pair_guard t = new(env);       return t; end
    "pair_inject":      begin crw_test_pair_inject t = new(env);      return t; end
    "pair_split":       begin crw_test_pair_split t = new(env);       return t; end
    "pair_squash_fill": begin crw_test_pair_squash_fill t = new(env); return t; end
    "pair_fault_fill":  begin crw_test_pair_fault_fill t = new(env);  return t; end
    "pair_reset":       begin crw_test_pair_reset t = new(env);       return t; end
    "pair_timing":      begin crw_test_pair_timing t = new(env);      return t; end
    default: return null;
  endcase
endfunction
