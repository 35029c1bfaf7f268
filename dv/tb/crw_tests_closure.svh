// ============================================================================
// crw_tests_closure.svh : merge over a UE, aq faults, fill-ahead, init
// ============================================================================

// ---------------------------------------------------------------- shared steps
class crw_test_closure extends crw_test_ecc;
  localparam bit [31:0] CLOSE_AREA = 32'h0000_C000;

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] close_word(int n, int bank);
    return CLOSE_AREA + 32'h20 * n + 4 * bank;
  endfunction

  // Two distinct codeword bits
  function void two_bits(output int a, output int b);
    a = $urandom_range(0, 38);
    do b = $urandom_range(0, 38); while (b == a);
  endfunction

  // Returns just after the edge at which the op was accepted
  task automatic wait_issued(crw_op o);
    while (!o.issued) step_to(crw_log::now + 1);
  endtask

  task automatic quiet_all();
    h[0].wait_quiet();
    h[1].wait_quiet();
    env.axi.wait_idle();
  endtask

  // A DMA read beat of a word that must answer SLVERR with zero data
  task automatic dma_expect_ue(string what, bit [31:0] w);
    crw_axi_burst rb;
    dma_read(w, 1, rb);
    dma.master.wait_burst(rb);
    crw_log::checks++;
    if (rb.rresp.size() < 1 || rb.rresp[0] !== CRW_AXI_SLVERR || rb.data[0] !== 0)
      crw_log::fail(what, CRW_DMA, 0, "axi-read", w, "SLVERR, data 0",
                    rb.rresp.size() ? $sformatf("resp %0d data 0x%016h", rb.rresp[0], rb.data[0]) : "none");
  endtask

  // Ownership cases met by the drain plans of a test
  localparam int PLAN_CASES = 5;

  string plan_case_name[PLAN_CASES] = '{"register given up to an older word", "older word waiting for a register",
                                        "FILL wait of the oldest store", "word waiting for an older store of its word",
                                        "word merged into an older store's word"};
  int    plan_case_count[PLAN_CASES];

  function void count_plan(crw_drain_plan p);
    plan_case_count[0] += p.given_up_to_older;
    plan_case_count[1] += p.older_waiting;
    plan_case_count[2] += p.oldest_fill_wait;
    plan_case_count[3] += p.word_shared;
    plan_case_count[4] += p.word_merged;
  endfunction

  function void note_plan_cases();
    foreach (plan_case_name[k]) crw_log::note($sformatf("drain plan, %s: %0d", plan_case_name[k], plan_case_count[k]));
  endfunction

  // First request cycle of a counter trace at which (value & m) >= n, or -1
  function longint count_reached(crw_csr_trace tr, bit [31:0] m, int shift, int n);
    longint c = tr.first;
    if (!tr.value.exists(c) && !tr.value.next(c)) return -1;
    do if (int'((tr.value[c] & m) >> shift) >= n) return c; while (tr.value.next(c));
    return -1;
  endfunction
endclass

// ---------------------------------------------------------------- store made whole by a merge over a UE
// Hart 0 writes a word whose codeword has two flipped bits with two or
// three partial stores in one 64-bit word. The first store, committed in t,
// has its fill granted in t + 1 at a free bank and its write in t + 3, so a
// later store committed in t + 1 or t + 2 merges into it after the fill.
// When the merge covers all four bytes the write is a whole write and stores
// a fresh codeword of the merged data. A merge that leaves the word partial,
// or a second store committed after the write, leaves the word poisoned with
// the new bytes. Hart 1 reads ecccnt in every cycle, so the fill's UE shows
// in t + 4. In the injection rounds a one-bit injection armed before the
// stores goes to the whole write and leaves a CE in the stored codeword.
class crw_test_ecc_merge_whole_over_ue extends crw_test_closure;
  localparam int V_HALVES    = 0;
  localparam int V_THREE     = 1;
  localparam int V_PARTIAL   = 2;
  localparam int V_LATE      = 3;
  localparam int V_INJECT    = 4;
  localparam int VARIANTS    = 5;
  localparam int PER_VARIANT = 6;

  string variant_name[VARIANTS] = '{"two halves merged after the fill", "three stores merged after the fill",
                                    "two bytes merged, still partial", "second half committed after the write",
                                    "two halves merged with an injection armed"};

  function new(crw_env env);
    super.new(env);
  endfunction

  // Stores of one round and the cycle offset of each commit after the first
  function void build(int n, int v, bit [31:0] w, ref crw_op s[$], ref int lag[$]);
    int first;
    int second;
    case (v)
      V_HALVES, V_INJECT, V_LATE: begin
        first = (n / VARIANTS) % 2;
        s.push_back(st(CRW_OP_SH, w + 2 * first, model.fresh_value(w + 2 * first, 2)));
        s.push_back(st(CRW_OP_SH, w + 2 * (1 - first), model.fresh_value(w + 2 * (1 - first), 2)));
        lag = '{0, (v == V_LATE) ? 5 : 2};
      end
      V_THREE: begin
        bit [31:0] at[3];
        bit [4:0]  op[3];
        int        order[3];
        at = '{w, w + 1, w + 2};
        op = '{CRW_OP_SB, CRW_OP_SB, CRW_OP_SH};
        order = '{0, 1, 2};
        order.shuffle();
        foreach (order[i])
          s.push_back(st(op[order[i]], at[order[i]], model.fresh_value(at[order[i]], crw_size(op[order[i]]))));
        lag = '{0, 1, 2};
      end
      default: begin
        first = $urandom_range(0, 3);
        do second = $urandom_range(0, 3); while (second == first);
        s.push_back(st(CRW_OP_SB, w + first, model.fresh_value(w + first, 1)));
        s.push_back(st(CRW_OP_SB, w + second, model.fresh_value(w + second, 1)));
        lag = '{0, 2};
      end
    endcase
    // The agent commits a store in the cycle after its response plus its
    // commit delay, and the stores answer in consecutive cycles.
    for (int i = 1; i < s.size(); i++) s[i].commit_delay = lag[i] - i;
  endfunction

  task automatic round(int n, int v);
    int           bank   = n % BANKS;
    bit [31:0]    w      = close_word(n, bank);
    bit [31:0]    old    = known[w];
    string        what   = $sformatf("round %0d: %s", n, variant_name[v]);
    crw_csr_trace cnt_tr = new();
    crw_op        s[$];
    int           lag[$];
    crw_op        fe     = fence(4'b0001, 4'b0001);
    bit [38:0]    planted;
    bit [38:0]    inj_mask;
    bit [31:0]    value;
    bit [3:0]     mask;
    bit [6:0]     syn;
    bit           whole;
    bit           merged;
    int           a;
    int           b;
    int           inj_bit;
    int           fills;
    longint       t;
    longint       fill;
    longint       last_write;
    longint       seen;

    clear_errors(1);
    inj_mask = 0;
    if (v == V_INJECT) begin
      inj_bit = $urandom_range(0, 38);
      inj_mask[inj_bit] = 1'b1;
      csr_wr(0, CRW_CSR_ECCINJ, INJ_ARM | 32'(inj_bit));
    end
    build(n, v, w, s, lag);
    two_bits(a, b);
    syn = crw_ecc_code::column(a) ^ crw_ecc_code::column(b);

    fork
      poll(1, CRW_CSR_ECCCNT, cnt_tr);
    join_none
    step_to(crw_log::now + 3);
    plant(w, a, b, planted);
    step_to(crw_log::now + 1);
    foreach (s[i]) h[0].push(s[i]);
    h[0].push(fe);
    h[0].wait_quiet();
    step_to(crw_log::now + 6);
    stop_poll(cnt_tr);

    // merged bytes, and which stores merged by their commit cycles
    t      = s[0].t_commit;
    fill   = t + 1;
    value  = old;
    mask   = 0;
    merged = 1;
    foreach (s[i]) begin
      bit [3:0]  m;
      bit [31:0] lanes;
      store_lanes(s[i].op, s[i].addr, s[i].sdata, m, lanes);
      value = merge(value, m, lanes);
      mask |= m;
      check_op({what, ": commit cycle"}, s[i], s[i].t_commit == t + lag[i], $sformatf("t + %0d", lag[i]),
               $sformatf("t %s", offset(s[i].t_commit - t)));
      if (s[i].t_commit > fill + 1) merged = 0;
    end
    whole = merged && mask == 4'hf;

    // the fill of the first store finds the UE in t + 1, seen in t + 4
    seen = count_reached(cnt_tr, 32'hffff_0000, 16, 1);
    crw_log::checks++;
    if (seen != fill + 3)
      crw_log::fail({what, ": UE of the fill counted"}, 0, s[0].tag, s[0].name(), w,
                    $sformatf("from cycle %0d (fill in t + 1)", fill + 3),
                    (seen < 0) ? "never" : $sformatf("from cycle %0d (fill in t %s)", seen, offset(seen - 3 - t)));

    // write grants: one merged write in t + 3, or the second store filled
    // over the poisoned word after the first write
    fills = 1;
    last_write = fill + 2;
    if (!merged) begin
      longint second_fill = s[1].t_commit + 1;
      fills = 2;
      last_write = second_fill + 2;
      seen = count_reached(cnt_tr, 32'hffff_0000, 16, 2);
      crw_log::checks++;
      if (seen != second_fill + 3)
        crw_log::fail({what, ": UE of the second fill counted"}, 0, s[1].tag, s[1].name(), w,
                      $sformatf("from cycle %0d", second_fill + 3),
                      (seen < 0) ? "never" : $sformatf("from cycle %0d", seen));
    end
    check_op({what, ": FENCE W accepted in the cycle after the last write"}, fe, fe.t_issue == last_write + 1,
             $sformatf("cycle %0d (t + %0d)", last_write + 1, last_write + 1 - t),
             $sformatf("cycle %0d (t %s)", fe.t_issue, offset(fe.t_issue - t)));

    // the stored word by the rule, and against the model
    if (whole) expect_cw({what, ": stored word"}, w, crw_ecc_code::encode(value) ^ inj_mask);
    else expect_poison({what, ": stored word"}, w, merged ? mask : 4'hf, value);
    env.bd_check_word(w);
    if (v == V_INJECT) csr_expect(0, CRW_CSR_ECCINJ, INJ_ARM | INJ_DONE, INJ_DONE, {what, ": injection taken"});
    check_errors(1, what, rec_of(1, fills > 1, 0, syn), w, 0, fills);

    // every reader sees the merged word, or the UE of the poisoned one
    if (whole) check_word_everywhere({what, ": word read back"}, w, value);
    else begin
      crw_op l0 = ld(CRW_OP_LW, w);
      crw_op l1 = ld(CRW_OP_LBU, w + $urandom_range(0, 3));
      h[0].exec(l0);
      h[1].exec(l1);
      check_fault({what, ": load of the poisoned word"}, l0, 1, CRW_CAUSE_LD_ACC);
      check_fault({what, ": byte load of the poisoned word"}, l1, 1, CRW_CAUSE_LD_ACC);
      dma_expect_ue({what, ": DMA read of the poisoned word"}, w);
    end
    if (whole) count_case("merge made the store whole after its fill");
    else if (merged) count_case("merge after the fill left the store partial");
    else count_case("second store written after the poisoned write");
    if (v == V_INJECT && whole) count_case("injection taken by a store made whole");
    crw_log::note($sformatf("%s: bits %0d and %0d, commits t %s, FENCE in t + %0d, %s", what, a, b,
                            offset(s[s.size() - 1].t_commit - t), fe.t_issue - t, whole ? "fresh codeword" : "poisoned"));

    if (v == V_INJECT) csr_wr(0, CRW_CSR_ECCINJ, 0);
    repair(w);
    clear_errors(1);
  endtask

  virtual task body();
    int rounds = VARIANTS * PER_VARIANT;
    settle(CLOSE_AREA, 8 * rounds);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
      h[k].fault_sq_max     = 0;
    end
    for (int n = 0; n < rounds; n++) round(n, n % VARIANTS);
    expect_cases('{"merge made the store whole after its fill", "merge after the fill left the store partial",
                   "second store written after the poisoned write", "injection taken by a store made whole"});
  endtask
endclass

// ---------------------------------------------------------------- aq LR or AMO answering a UE fault
// Hart 0 makes a partial store to bank S and then an LR.aq or AMO.aq to a
// word X of another bank with two flipped bits, and a load of a word Z of a
// third bank d cycles after the atomic's acceptance A. The atomic is first
// offered in O, the later of the cycle after its commit and the cycle after
// the store's write, which is granted three cycles after the store's
// commit at a free bank. An LR is granted in O and answers in R = O + 2, an
// AMO has its fill in O and its write in O + 2 and answers in R = O + 4,
// both with a fault (cause 5 for the LR, 7 for the AMO). The atomic takes the slot from
// O to R - 2 and its barrier is pending from A + 1 to R - 1.
//
// The load presented in P is accepted in P, or in R - 1 when P falls in the
// slot. Accepted before R - 1 it waits and replays in R + 1, so it answers
// in R + 3, else it answers two cycles after its acceptance. In the late
// rounds hart 0 squashes from the atomic only in R + 8, after the load's
// response, and in the prompt rounds in R + 1, which removes the load
// wherever it is, so it is accepted again in R + 2 and answers in R + 4.
// The atomic is committed, so it stays answered and is never issued again,
// the older store is written and the UE stays in X.
class crw_test_ecc_aq_fault_barrier extends crw_test_closure;
  localparam int DELAYS      = 11;
  localparam int LATE_SQUASH = 8;

  int waited[2];
  int in_last[2];
  int slot_refused[2];
  int after_end[2];

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, bit amo, bit prompt, int d);
    int        bank_x   = n % BANKS;
    bit [31:0] x        = close_word(n, bank_x);
    bit [31:0] s_word   = close_word(n, (bank_x + 3) % BANKS);
    bit [31:0] z        = close_word(n, (bank_x + 5) % BANKS);
    bit [31:0] s_addr   = s_word + 2 * (n % 2);
    bit [4:0]  amo_ops[9] = '{CRW_OP_AMOSWAP, CRW_OP_AMOADD, CRW_OP_AMOXOR, CRW_OP_AMOAND, CRW_OP_AMOOR,
                              CRW_OP_AMOMIN, CRW_OP_AMOMAX, CRW_OP_AMOMINU, CRW_OP_AMOMAXU};
    crw_op     older    = st(CRW_OP_SH, s_addr, model.fresh_value(s_addr, 2));
    crw_op     at;
    crw_op     young    = ld(CRW_OP_LW, z);
    string     what;
    bit [38:0] planted;
    bit [31:0] s_value;
    bit [3:0]  m;
    bit [31:0] lanes;
    int        a;
    int        b;
    longint    start;
    longint    p;
    longint    r;
    longint    offer;
    longint    r_expected;
    longint    acc_expected;
    longint    rsp_expected;
    longint    acc_of[int];
    longint    rsp_of[int];
    longint    acc[$];
    longint    rsp[$];

    at = atomic_op(amo ? amo_ops[$urandom_range(0, 8)] : CRW_OP_LR, x, $urandom());
    at.aq = 1;
    what  = $sformatf("round %0d: %s over a UE, %s squash, load presented in A + %0d", n, at.name(),
                      prompt ? "prompt" : "late", d + 1);
    r = -1;

    clear_errors(1);
    two_bits(a, b);
    plant(x, a, b, planted);
    step_to(crw_log::now + 1);
    h[0].push(older);
    h[0].push(at);
    wait_issued(at);
    start = at.t_issue;
    p     = start + d + 1;

    // Every accepted issue of the load with its response, and the squash
    // moved after the load's response in the late rounds. The agent sets
    // the squash cycle at the response edge and reads it half a cycle later.
    forever begin
      if (crw_log::now == p - 1) h[0].push(young);
      if (at.answered && r < 0) begin
        r = at.t_rsp;
        if (!prompt) at.sq_due = r + LATE_SQUASH;
      end
      if (young.issued && !acc_of.exists(young.issues)) acc_of[young.issues] = young.t_issue;
      if (young.answered && !rsp_of.exists(young.issues)) rsp_of[young.issues] = young.t_rsp;
      if (at.done && young.done && crw_log::now >= p) break;
      step_to(crw_log::now + 1);
    end
    quiet_all();
    foreach (acc_of[i]) begin
      acc.push_back(acc_of[i]);
      rsp.push_back(rsp_of.exists(i) ? rsp_of[i] : -1);
    end
    while (acc.size() < 2) begin
      acc.push_back(-1);
      rsp.push_back(-1);
    end

    // the atomic's own timing and fault
    offer = at.t_commit + 1;
    if (older.t_commit + 4 > offer) offer = older.t_commit + 4;
    r_expected = offer + (amo ? 4 : 2);
    check_op({what, ": fault response cycle"}, at, r == r_expected,
             $sformatf("cycle %0d (first offer %0d)", r_expected, offer), $sformatf("cycle %0d", r));
    check_fault({what, ": fault"}, at, 1, amo ? CRW_CAUSE_ST_ACC : CRW_CAUSE_LD_ACC);
    check_op({what, ": committed atomic issued again"}, at, at.issues == 1, "one issue",
             $sformatf("%0d issues", at.issues));

    // acceptance by the slot, then wait or no wait by the barrier
    acc_expected = (p >= offer && p <= r - 2) ? r - 1 : p;
    if (prompt && acc_expected >= r + 1) acc_expected = (p == r + 1) ? r + 2 : p;
    rsp_expected = (acc_expected < r - 1) ? r + 3 : acc_expected + 2;
    check_op({what, ": load accepted"}, young, acc[0] == acc_expected,
             $sformatf("cycle %0d (R %s)", acc_expected, offset(acc_expected - r)),
             $sformatf("cycle %0d (R %s)", acc[0], offset(acc[0] - r)));
    if (prompt && acc_expected <= r) begin
      // removed by the squash in R + 1, answered at most in that cycle
      check_op({what, ": load answered after the squash that removed it"}, young,
               rsp[0] < 0 || rsp[0] <= r + 1, $sformatf("no response after cycle %0d", r + 1),
               $sformatf("response in cycle %0d", rsp[0]));
      check_op({what, ": load issued again after the squash"}, young, acc[1] == r + 2 && rsp[1] == r + 4,
               $sformatf("accepted in %0d, answered in %0d", r + 2, r + 4),
               $sformatf("accepted in %0d, answered in %0d", acc[1], rsp[1]));
    end else begin
      check_op({what, ": load response"}, young, rsp[0] == rsp_expected,
               $sformatf("cycle %0d (R %s)", rsp_expected, offset(rsp_expected - r)),
               $sformatf("cycle %0d (R %s)", rsp[0], offset(rsp[0] - r)));
    end
    check_value({what, ": load value"}, 0, young, known[z], young.rdata);

    // nothing older disturbed, and the UE left in X
    store_lanes(older.op, older.addr, older.sdata, m, lanes);
    s_value = merge(known[s_word], m, lanes);
    known[s_word] = s_value;
    check_word_everywhere({what, ": older store"}, s_word, s_value);
    expect_cw({what, ": word of the atomic"}, x, planted);
    env.bd_check_word(x);
    check_errors(1, what, rec_of(1, 0, 0, crw_ecc_code::column(a) ^ crw_ecc_code::column(b)), x, 0, 1);

    if (acc_expected < r - 1) waited[amo]++;
    else if (acc_expected == r - 1 && p != r - 1) slot_refused[amo]++;
    else if (acc_expected == r - 1) in_last[amo]++;
    else after_end[amo]++;
    crw_log::note($sformatf("%s: A %0d, first offer A + %0d, R A + %0d, load accepted R %s, answered %s%s", what,
                            start, offer - start, r - start, offset(acc[0] - r),
                            (rsp[0] < 0) ? "never" : {"R ", offset(rsp[0] - r)},
                            (acc[1] >= 0) ? $sformatf(", again in R %s", offset(acc[1] - r)) : ""));
    repair(x);
    clear_errors(1);
  endtask

  virtual task body();
    int rounds = 4 * DELAYS;
    settle(CLOSE_AREA, 8 * rounds);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
      h[k].fault_sq_max     = 0;
    end
    for (int n = 0; n < rounds; n++) round(n, (n / DELAYS) % 2, n / (2 * DELAYS), n % DELAYS);
    for (int k = 0; k < 2; k++) begin
      string name = k ? "AMO.aq" : "LR.aq";
      expect_true(waited[k] > 0, {"no load waited for the barrier of an ", name}, 0, CLOSE_AREA, "one or more", "none");
      expect_true(slot_refused[k] > 0, {"no load refused while an ", name, " held the slot"}, 0, CLOSE_AREA,
                  "one or more", "none");
      expect_true(in_last[k] > 0, {"no load presented in the last pending cycle of an ", name}, 0, CLOSE_AREA,
                  "one or more", "none");
      expect_true(after_end[k] > 0, {"no load after the barrier of an ", name, " ended"}, 0, CLOSE_AREA,
                  "one or more", "none");
      crw_log::note($sformatf({"%s: %0d loads waited, %0d refused in the slot, %0d in the last pending cycle, ",
                               "%0d after the end"},
                              name, waited[k], slot_refused[k], in_last[k], after_end[k]));
    end
  endtask
endclass

// ---------------------------------------------------------------- write cycle of a store filled ahead
// One store of a fill-ahead round and the grants the rules give it
class crw_ahead_store;
  crw_op     op;
  int        bank;
  bit        partial;
  bit [31:0] word;
  bit [31:0] value;
  bit        planted;
  int        slack;
  longint    issue;
  longint    commit;
  longint    fill;
  longint    write;
  bit        second;
endclass

// Hart 0 writes a head store S0 and one to three stores behind it, each in
// its own 64-bit word, at banks no other agent uses except in the busy
// rounds below, and then a FENCE W, which is accepted in the cycle after
// the last write grant. In the guard rounds hart 1 holds S0 with an LR on
// its granule until its SC ends the guard in E. Every partial word holds a
// planted CE, and hart 0 reads ecccnt in every cycle, so each fill grant F
// is seen as a count in F + 3. The fill and write cycles come from the
// drain plan of the reference model, which applies the write timing, pair
// write and fill-ahead rules at free banks to the acceptance and commit
// cycles of the stores, with the head held up to E in the guard rounds.
// A store behind the head takes a fill register in its C2 and can fill in
// that cycle, with or without its commit and the head's offer, and the
// store after the head can be written with the head's last word.
//
// In the busy rounds hart 1 loads other rows of the second store's bank in
// every cycle after its LR, and hart 0 loads one of them in C2 of the
// second store, the first cycle of its fill. Hart 0's load wins the bank
// by the round robin, so hart 1 has the turn in the next cycle and the
// fill comes two cycles late. The rule allows
// it two grants to the others, so a fill or write at that bank, and the
// FENCE, may come up to two cycles later than at a free bank.
//
// In every second round without a guard the cycles are also worked out
// before the stores are pushed, from the cycles the agent will give them,
// and hart 1 loads the last store's word so that the loads are granted in
// W - 1 and W + 1 around its write W. The first must return the old value
// and the second the new one. That word holds no planted CE, so the loads
// count no error. A load of another agent keeps a second off its bank and
// takes the bank from a write of hart 0, so no load is placed when the
// plan has another grant at that bank in W - 1 or W + 1.
class crw_test_fill_ahead_write_cycle extends crw_test_closure;
  localparam int VARIANTS    = 11;
  localparam int PER_VARIANT = 4;
  localparam int SC_AT       = 24;
  localparam int ROW0        = 64;

  string variant_name[VARIANTS] = '{"partial head and one", "partial head and two", "partial head and three",
                                    "whole head and two", "second store at the head's bank",
                                    "third store at the second's bank", "held whole head and two",
                                    "held partial head and three", "second store committed late",
                                    "held partial head, whole second and two",
                                    "held partial head and two, second store's bank busy"};
  int    variant_rounds[VARIANTS];
  int    ahead_writes;
  int    ahead_seconds;
  int    probes;
  int    probes_dropped;
  int    contended;

  function new(crw_env env);
    super.new(env);
  endfunction

  function void plan(crw_ahead_store s[$], longint held_to, bit counted = 0);
    crw_drain_plan p = new();
    foreach (s[i]) void'(p.add(s[i].op.addr, crw_size(s[i].op.op), s[i].issue, s[i].commit, (i == 0) ? held_to : -1));
    p.run();
    if (counted) count_plan(p);
    foreach (s[i]) begin
      crw_drain_word x = p.word(i, s[i].word);
      s[i].fill  = x.fill;
      s[i].write  = (p.finished && p.undecided == 0) ? x.write : -1;
      s[i].second = x.second;
    end
  endfunction

  // No other grant of the plan at the last store's bank next to its write
  function bit probe_fits(crw_ahead_store s[$]);
    int     last = s.size() - 1;
    longint w    = s[last].write;
    for (int i = 0; i < last; i++) begin
      if (s[i].bank != s[last].bank) continue;
      if (s[i].fill == w - 1 || s[i].fill == w + 1 || s[i].write == w - 1 || s[i].write == w + 1) return 0;
    end
    return 1;
  endfunction

  // Banks of one round: the head's granule is kept free of the others in
  // the guard rounds, and the variants may put a store at an earlier bank
  function void pick_banks(int v, int count, ref int banks[$]);
    int pool[$];
    for (int b = 0; b < BANKS; b++) pool.push_back(b);
    pool.shuffle();
    banks.delete();
    banks.push_back(pool.pop_front());
    if (v inside {6, 7, 9, 10}) begin
      foreach (pool[i]) begin
        if (pool[i] == (banks[0] ^ 1)) begin
          pool.delete(i);
          break;
        end
      end
    end
    for (int i = 1; i < count; i++) banks.push_back(pool.pop_front());
    if (v == 4) banks[1] = banks[0];
    if (v == 5) banks[2] = banks[1];
  endfunction

  task automatic round(int n, int v);
    int             count   = (v == 0) ? 2 : ((v inside {2, 7, 9}) ? 4 : 3);
    bit             guarded = v inside {6, 7, 9, 10};
    bit             busy    = v == 10;
    string          what    = $sformatf("round %0d: %s", n, variant_name[v]);
    crw_ahead_store s[$];
    int             banks[$];
    crw_csr_trace   cnt_tr  = new();
    crw_op          fe      = fence(4'b0001, 4'b0001);
    crw_op          lr;
    crw_op          sc;
    bit [31:0]      lr_word;
    bit [38:0]      planted;
    longint         held_to = -1;
    longint         expected;
    longint         lr_edge;
    int             last;
    int             planted_count;
    int             fails;
    bit             late_fill;
    bit             probe   = !guarded && (n / VARIANTS) % 2 == 1;
    longint         predicted[$];
    longint         start;
    crw_op          read_old;
    crw_op          read_new;

    pick_banks(v, count, banks);
    for (int i = 0; i < count; i++) begin
      crw_ahead_store e = new();
      bit [4:0]       op;
      bit [31:0]      addr;
      bit [3:0]       m;
      bit [31:0]      lanes;
      e.bank    = banks[i];
      e.word    = word_at(e.bank, ROW0 + 8 * n + i);
      e.partial = !((i == 0 && v inside {3, 6}) || (i == 1 && v == 9));
      op        = e.partial ? (($urandom_range(0, 1) == 0) ? CRW_OP_SB : CRW_OP_SH) : CRW_OP_SW;
      addr      = e.word + ((op == CRW_OP_SB) ? $urandom_range(0, 3) : ((op == CRW_OP_SH) ? 2 * $urandom_range(0, 1) : 0));
      e.op      = st(op, addr, model.fresh_value(addr, crw_size(op)));
      store_lanes(op, addr, e.op.sdata, m, lanes);
      e.value   = merge(known[e.word], m, lanes);
      s.push_back(e);
    end
    if (v == 8) s[1].op.commit_delay = 2;
    last = s.size() - 1;

    clear_errors(0);
    if (guarded) begin
      lr_word = s[0].word ^ 32'h4;
      lr = atomic_op(CRW_OP_LR, lr_word);
      sc = atomic_op(CRW_OP_SC, lr_word, model.fresh_value(lr_word, 4));
      h[1].exec(lr);
      lr_edge = lr.t_rsp;
      if (busy)
        for (int k = 0; k < 16; k++)
          h[1].push(ld(CRW_OP_LW, word_at(s[1].bank, ROW0 + 8 * VARIANTS * PER_VARIANT + k % 8)));
    end
    planted_count = 0;
    foreach (s[i]) begin
      s[i].planted = s[i].partial && !(probe && i == last);
      if (s[i].planted) begin
        plant(s[i].word, $urandom_range(0, 38), -1, planted);
        planted_count++;
      end
    end
    fork
      poll(0, CRW_CSR_ECCCNT, cnt_tr);
    join_none
    foreach (s[i]) s[i].slack = (busy && s[i].bank == s[1].bank) ? 2 : 0;
    step_to(crw_log::now + 2);

    // Pushed at this edge, the stores are accepted in consecutive cycles
    // and answer two cycles later, and the agent commits each in the cycle
    // after its response and commit delay, in program order.
    start = crw_log::now;
    foreach (s[i]) begin
      s[i].issue  = start + 1 + i;
      s[i].commit = start + 1 + i + 2 + ((s[i].op.commit_delay > 0) ? s[i].op.commit_delay : 0) + 1;
      if (i > 0 && s[i].commit <= s[i - 1].commit) s[i].commit = s[i - 1].commit + 1;
      predicted.push_back(s[i].commit);
    end
    plan(s, -1);
    if (probe && !probe_fits(s)) begin
      probe = 0;
      probes_dropped++;
    end
    foreach (s[i]) h[0].push(s[i].op);
    if (busy) begin
      h[0].push(ld(CRW_OP_LW, word_at(s[1].bank, ROW0 + 8 * VARIANTS * PER_VARIANT)));
    end
    h[0].push(fe);
    if (probe) begin
      longint w_last = s[last].write;
      read_old = ld(CRW_OP_LW, s[last].word);
      read_new = ld(CRW_OP_LW, s[last].word);
      step_to(w_last - 2);
      h[1].push(read_old);
      step_to(w_last);
      h[1].push(read_new);
      h[1].wait_done(read_new);
      check_op({what, ": load granted in the cycle before the write"}, read_old,
               read_old.t_issue == w_last - 1 && read_old.t_rsp == w_last + 1,
               $sformatf("accepted in %0d, answered in %0d", w_last - 1, w_last + 1),
               $sformatf("accepted in %0d, answered in %0d", read_old.t_issue, read_old.t_rsp));
      check_op({what, ": load granted in the cycle after the write"}, read_new,
               read_new.t_issue == w_last + 1 && read_new.t_rsp == w_last + 3,
               $sformatf("accepted in %0d, answered in %0d", w_last + 1, w_last + 3),
               $sformatf("accepted in %0d, answered in %0d", read_new.t_issue, read_new.t_rsp));
      check_value({what, ": last store's word read before its write"}, 1, read_old, known[s[last].word], read_old.rdata);
      check_value({what, ": last store's word read after its write"}, 1, read_new, s[last].value, read_new.rdata);
    end
    if (guarded) begin
      step_to(lr_edge + SC_AT);
      h[1].push(sc);
      h[1].wait_done(sc);
      held_to = sc.t_rsp - 2;
      check_value({what, ": SC ending the guard"}, 1, sc, 0, sc.rdata);
      check_op({what, ": guard ended by the SC"}, sc, held_to < lr_edge + 62, $sformatf("before cycle %0d", lr_edge + 62),
               $sformatf("cycle %0d", held_to));
      check_op({what, ": head still buffered when the guard ended"}, fe, !fe.issued || fe.t_issue > held_to,
               $sformatf("FENCE after cycle %0d", held_to), $sformatf("cycle %0d", fe.t_issue));
    end
    h[0].wait_quiet();
    step_to(crw_log::now + 4);
    stop_poll(cnt_tr);

    // fills by the count of CEs, the last write by the FENCE
    foreach (s[i]) begin
      if (probe)
        check_op({what, $sformatf(": S%0d committed in the cycle the probe was placed for", i)}, s[i].op,
                 s[i].op.t_commit == predicted[i], $sformatf("cycle %0d", predicted[i]),
                 $sformatf("cycle %0d", s[i].op.t_commit));
      s[i].issue  = s[i].op.t_issue;
      s[i].commit = s[i].op.t_commit;
    end
    plan(s, held_to, 1);
    expected = s[last].write + 1;
    check_op({what, ": FENCE W accepted in the cycle after the last write"}, fe,
             s[last].write >= 0 && fe.t_issue >= expected && fe.t_issue <= expected + (busy ? 2 : 0),
             busy ? $sformatf("cycle %0d to %0d", expected, expected + 2) : $sformatf("cycle %0d", expected),
             $sformatf("cycle %0d", fe.t_issue));
    fails = 0;
    for (longint q = cnt_tr.first; q < cnt_tr.last; q++) begin
      int want = 0;
      int least = 0;
      int got;
      if (!cnt_tr.has(q)) continue;
      foreach (s[i]) begin
        if (s[i].planted && s[i].fill >= 0 && s[i].fill <= q - 3) want++;
        if (s[i].planted && s[i].fill >= 0 && s[i].fill + s[i].slack <= q - 3) least++;
      end
      got = cnt_tr.value[q][15:0];
      crw_log::checks++;
      if (got < want) late_fill = 1;
      if ((got > want || got < least) && fails++ == 0) begin
        string plan_text = "";
        foreach (s[i])
          plan_text = {plan_text, $sformatf(" S%0d bank %0d commit %0d fill %0d write %0d;", i, s[i].bank,
                                            s[i].op.t_commit, s[i].fill, s[i].write)};
        crw_log::fail({what, ": fills counted by ecccnt"}, 0, s[0].op.tag, "csrr", s[0].word,
                      $sformatf("%0d to %0d CEs by the request of cycle %0d (%s)", least, want, q, plan_text),
                      $sformatf("%0d", got));
      end
    end
    check_op({what, ": every planted CE counted once"}, fe,
             cnt_tr.has(cnt_tr.last - 1) && cnt_tr.value[cnt_tr.last - 1][15:0] == planted_count,
             $sformatf("%0d", planted_count),
             cnt_tr.has(cnt_tr.last - 1) ? $sformatf("%0d", cnt_tr.value[cnt_tr.last - 1][15:0]) : "none");

    foreach (s[i]) begin
      if (i > 0 && s[i].partial && s[i].fill >= 0 && s[i].fill < s[i - 1].write) ahead_writes++;
      if (s[i].second) ahead_seconds++;
      expect_clean({what, $sformatf(": word of S%0d", i)}, s[i].word, s[i].value);
      env.bd_check_word(s[i].word);
      known[s[i].word] = s[i].value;
    end
    check_word_everywhere({what, ": last store read back"}, s[last].word, s[last].value);
    if (guarded) begin
      known[lr_word] = sc.sdata;
      check_word_everywhere({what, ": SC word read back"}, lr_word, sc.sdata);
    end
    variant_rounds[v]++;
    if (probe) probes++;
    if (busy && (late_fill || fe.t_issue > expected)) contended++;
    begin
      string text = "";
      foreach (s[i])
        text = {text, $sformatf(" S%0d commit c %s fill %s write %s;", i, offset(s[i].op.t_commit - s[0].op.t_commit),
                                (s[i].fill < 0) ? "-" : offset(s[i].fill - s[0].op.t_commit),
                                offset(s[i].write - s[0].op.t_commit))};
      crw_log::note($sformatf("%s:%s FENCE c %s%s", what, text, offset(fe.t_issue - s[0].op.t_commit),
                              guarded ? $sformatf(", guard ended c %s", offset(held_to - s[0].op.t_commit)) : ""));
    end
    quiet_all();
  endtask

  virtual task body();
    int rounds = VARIANTS * PER_VARIANT;
    settle_rows(8 * rounds + 8);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    for (int n = 0; n < rounds; n++) round(n, n % VARIANTS);
    expect_true(ahead_writes > 0, "no fill made before the previous write", 0, 0, "one or more", "none");
    expect_true(probes > 0, "no round read the last store's word around its write", 1, 0, "one or more", "none");
    expect_true(contended > 0, "no busy round had a fill or a write delayed by the other hart", 1, 0, "one or more",
                "none");
    crw_log::note($sformatf("%0d stores had their fill before the write of the store ahead of them", ahead_writes));
    crw_log::note($sformatf("%0d stores written as a second, %0d probe rounds without loads", ahead_seconds,
                            probes_dropped));
    crw_log::note($sformatf("%0d of %0d busy rounds had a fill or a write later than at a free bank", contended,
                            variant_rounds[10]));
    note_plan_cases();
  endtask

  // Known values in every row the rounds use, from hart 0
  task automatic settle_rows(int rows);
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < rows; r++) begin
        bit [31:0] a = word_at(b, ROW0 + r);
        known[a] = model.fresh_value(a, 4);
        h[0].push(mk(CRW_OP_SW, a, known[a]));
      end
      drain(0);
    end
  endtask
endclass

// ---------------------------------------------------------------- LR and SC across an initialization
// An initialization writes the zero codeword everywhere but is not a write
// of an agent, so it clears no reservation: an SC after an LR succeeds when
// the initialization lies between them, when the SC waits through it and
// when the LR waits through it and reads zero. A store of the other hart to
// the granule accepted during the initialization is granted after it and
// clears the reservation, so that SC fails. The granules lie in low rows,
// which the initialization writes while the LR's guard is active, and the
// guard does not hold those writes. An access accepted during the
// initialization is granted after it, so it answers in w + 4099 or later
// for the INIT write in w.
class crw_test_lrsc_across_init extends crw_test_closure;
  localparam int K_BETWEEN   = 0;
  localparam int K_SC_WAITS  = 1;
  localparam int K_LR_WAITS  = 2;
  localparam int K_OTHER     = 3;
  localparam int K_OWN_INIT  = 4;
  localparam int KINDS       = 5;
  localparam int GUARD_LAST  = 62;

  // Low rows, so the initialization writes the granule while the LR's
  // guard is still active
  localparam bit [31:0] LOW_AREA = 32'h0000_0100;

  string kind_name[KINDS] = '{"initialization between LR and SC", "SC waiting through the initialization",
                              "LR waiting through the initialization",
                              "other hart's store waiting through the initialization", "initialization by the LR's hart"};

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 200000;
  endfunction

  task automatic round(int n, int kind);
    int        hart    = (kind == K_OWN_INIT) ? 1 : 0;
    int        other   = 1 - hart;
    int        starter = (kind == K_OWN_INIT) ? hart : other;
    bit [31:0] granule = LOW_AREA + 32'h40 * n;
    bit [31:0] word    = granule + 4 * (n % 2);
    bit [31:0] side    = word ^ 32'h4;
    crw_op     lr      = atomic_op(CRW_OP_LR, word);
    crw_op     sc      = atomic_op(CRW_OP_SC, word, model.fresh_value(word, 4));
    crw_op     wr      = st(CRW_OP_SW, side, model.fresh_value(side, 4));
    crw_op     fe      = fence(4'b0001, 4'b0001);
    string     what    = $sformatf("round %0d: %s", n, kind_name[kind]);
    bit [31:0] old;
    longint    w;
    longint    first_grant;
    bit        expect_fail;

    if (kind != K_LR_WAITS) begin
      h[hart].exec(lr);
      check_value({what, ": LR before the initialization"}, hart, lr, known[word], lr.rdata);
    end
    csr_now(starter, 1, CRW_CSR_ECCCTL, CTL_INIT, old, w);
    first_grant = w + INIT_ROWS + 1;
    case (kind)
      K_SC_WAITS: h[hart].push(sc);
      K_LR_WAITS: h[hart].push(lr);
      K_OTHER: begin
        h[other].push(wr);
        h[other].push(fe);
      end
      default: ;
    endcase
    init_end(w);
    quiet_all();

    if (kind == K_LR_WAITS) begin
      check_op({what, ": LR granted after the initialization"}, lr, lr.t_rsp >= first_grant + 2,
               $sformatf("response in %0d or later", first_grant + 2), $sformatf("cycle %0d", lr.t_rsp));
      check_value({what, ": LR of the zeroed word"}, hart, lr, 0, lr.rdata);
    end
    if (kind != K_SC_WAITS) h[hart].exec(sc);
    else check_op({what, ": SC granted after the initialization"}, sc, sc.t_rsp >= first_grant + 2,
                  $sformatf("response in %0d or later", first_grant + 2), $sformatf("cycle %0d", sc.t_rsp));
    if (kind == K_OTHER)
      check_op({what, ": other hart's store granted after the initialization"}, fe, fe.t_issue >= first_grant + 1,
               $sformatf("FENCE W in %0d or later", first_grant + 1), $sformatf("cycle %0d", fe.t_issue));

    if (kind != K_LR_WAITS && w + 1 + word[16:5] < lr.t_rsp + GUARD_LAST)
      count_case("granule initialized while the LR's guard was active");
    expect_fail = kind == K_OTHER;
    check_value({what, ": SC"}, hart, sc, expect_fail ? 1 : 0, sc.rdata);
    known[word] = expect_fail ? 0 : sc.sdata;
    known[side] = (kind == K_OTHER) ? wr.sdata : 0;
    check_word_everywhere({what, ": word of the LR and SC"}, word, known[word]);
    check_word_everywhere({what, ": other word of the granule"}, side, known[side]);
    count_case(kind_name[kind]);
    crw_log::note($sformatf("%s: INIT written in %0d, LR answered in %0d, SC in %0d with %0d", what, w, lr.t_rsp,
                            sc.t_rsp, sc.rdata));
  endtask

  virtual task body();
    settle(LOW_AREA, 16 * KINDS);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
      h[k].hang_limit       = 3 * INIT_ROWS;
    end
    for (int n = 0; n < KINDS; n++) begin
      // words of later rounds are zero after each initialization
      for (int i = 0; i < 16 * KINDS; i++) if (n > 0) known[LOW_AREA + 4 * i] = 0;
      round(n, n);
    end
    begin
      string names[$];
      foreach (kind_name[k]) names.push_back(kind_name[k]);
      names.push_back("granule initialized while the LR's guard was active");
      expect_cases(names);
    end
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_closure(string name, crw_env env);
  case (name)
    "ecc_merge_whole_over_ue": begin crw_test_ecc_merge_whole_over_ue t = new(env); return t; end
    "ecc_aq_fault_barrier":    begin crw_test_ecc_aq_fault_barrier t = new(env);    return t; end
    "fill_ahead_write_cycle":  begin crw_test_fill_ahead_write_cycle t = new(env);  return t; end
    "lrsc_across_init":        begin crw_test_lrsc_across_init t = new(env);        return t; end
    default: return null;
  endcase
endfunction
