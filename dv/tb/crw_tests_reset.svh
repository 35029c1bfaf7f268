// ============================================================================
// crw_tests_reset.svh : reset falling late in a cycle or with a request
// ============================================================================

// ---------------------------------------------------------------- late reset in traffic
// rst_ni falls between 8.5 ns and 9.8 ns into cycle r. In r the oldest
// store A of hart 0, committed in r - 1, waits at bank b while the load B of
// hart 0 to another row of b is taken and granted. Both harts and the AXI
// port present requests, store data, commits, squashes and bursts in r and
// r + 1, away from bank b and from the bank of hart 1's store C.
//
// Hart 0 presents A in r - 4, G in r - 3 (committed in r), D in r - 2 (data
// in r, committed in r + 1), B in r and X with its data in r + 1. Hart 1
// commits C in r - 1, r or r + 1, and presents E in r - 1 or r, squashed
// one cycle later, and then F.
//
// A is offered in r + 1, because a load of its hart was granted at bank b
// while it waited, and no other request for b is made then, so A is
// written. C is granted in the cycle after its commit and is written unless
// committed in r + 1. D, X, E and F are never granted by r + 1. Every word of
// the rows involved is then compared exactly, and G and the DMA words are
// judged by the model. Each port presents an access in the first cycle
// after reset.
class crw_test_reset_async_late extends crw_test_gaps;
  localparam bit [31:0] AREA   = 32'h0000_8000;
  localparam bit [31:0] NOISE  = 32'h0000_c000;
  localparam int        ROWS   = 16;
  localparam int        ROUNDS = 16;

  bit [31:0] known[bit [31:0]];
  bit [31:0] loose[$];
  int        hit_case;
  int        axi_taken[3][2];
  int        port_taken[2][5][2];
  longint    round_r = -1;

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] word_at(int n, int row, int bank);
    return AREA + n * ROWS * 32 + row * 32 + bank * 4;
  endfunction

  function bit [31:0] changed(bit [31:0] addr);
    bit [31:0] value = $urandom();
    return (value == known[addr]) ? ~value : value;
  endfunction

  task automatic settle(int n);
    for (int row = 0; row < ROWS; row++) begin
      for (int bank = 0; bank < CRW_NUM_BANKS; bank++) begin
        bit [31:0] a = word_at(n, row, bank);
        known[a] = $urandom();
        h[0].push(mk(CRW_OP_SW, a, known[a]));
      end
    end
    for (int i = 0; i < 64; i++) h[1].push(mk(CRW_OP_SW, NOISE + n * 256 + 4 * i, $urandom()));
    drain(0);
    drain(1);
  endtask

  function crw_op store(bit [31:0] addr, int data_delay, int commit_delay);
    crw_op o = mk(CRW_OP_SW, addr, changed(addr));
    o.data_delay   = data_delay;
    o.commit_delay = commit_delay;
    return o;
  endfunction

  function int free_bank(int b, int b1);
    int bank;
    do bank = $urandom_range(0, CRW_NUM_BANKS - 1); while (bank == b || bank == b1);
    return bank;
  endfunction

  task automatic step();
    @(h[0].vif.cb);
    #0.5;
  endtask

  // ------------------------------------------------------------ one round
  task automatic round(int n);
    int        b      = $urandom_range(0, CRW_NUM_BANKS - 1);
    int        b1     = (b + $urandom_range(1, CRW_NUM_BANKS - 1)) % CRW_NUM_BANKS;
    int        row_a  = $urandom_range(1, 6);
    int        row_b  = $urandom_range(8, 14);
    int        row_c  = $urandom_range(1, 14);
    int        pad    = $urandom_range(0, 2);
    int        place  = $urandom_range(0, 2);
    int        late_e = $urandom_range(0, 1);
    bit        sq_b   = $urandom_range(0, 1);
    int        writes = $urandom_range(2, 4);
    int        reads  = $urandom_range(2, 3);
    int        lead   = $urandom_range(0, 3);
    bit        csr_late = $urandom_range(0, 1);
    int        csr_hart;
    bit [31:0] a      = word_at(n, row_a, b);
    bit [31:0] bw     = word_at(n, row_b, b);
    bit [31:0] c      = word_at(n, row_c, b1);
    bit [31:0] g      = word_at(n, $urandom_range(0, ROWS - 1), free_bank(b, b1));
    bit [31:0] d      = word_at(n, $urandom_range(0, ROWS - 1), free_bank(b, b1));
    bit [31:0] x      = word_at(n, $urandom_range(0, ROWS - 1), free_bank(b, b1));
    bit [31:0] e      = word_at(n, $urandom_range(0, ROWS - 1), free_bank(b, b1));
    bit [31:0] f      = word_at(n, $urandom_range(0, ROWS - 1), free_bank(b, b1));
    crw_op     st_a;
    crw_op     st_c;
    crw_op     st_d;
    crw_op     st_g;
    crw_op     ld_b;
    crw_op     op_x;
    crw_op     op_e;
    crw_op     op_f;
    crw_op     first[2];
    longint    r;
    bit [31:0] expected;
    bit [31:0] dropped[4];
    crw_axi_burst bursts[$];
    crw_axi_burst first_read;
    longint    offset;
    int        rows[2];
    string     when;

    settle(n);
    while (g == d || g == x || g == e || g == f)
      g = word_at(n, $urandom_range(0, ROWS - 1), free_bank(b, b1));
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    h[0].squash_req_pct = $urandom_range(0, 1) * 100;
    h[1].squash_req_pct = $urandom_range(0, 1) * 100;
    env.cycles(4);

    // hart 1 store C first, so its commit cycle can be chosen
    st_c = store(c, 0, 0);
    h[1].push(st_c);
    while (!st_c.issued) step();
    r = st_c.t_issue + 5 + pad;
    round_r = r;
    st_c.commit_delay = int'(r - 1 + place - (st_c.t_issue + 3));

    // hart 0 from r - 4 to r + 1
    st_a = store(a, 0, 0);
    st_g = store(g, 0, 0);
    st_d = store(d, 2, 0);
    ld_b = mk(CRW_OP_LW, bw);
    op_x = store(x, 0, 0);
    ld_b.squash_at = sq_b;
    for (int i = 0; i < pad; i++) h[0].push(nop());
    h[0].push(st_a);
    h[0].push(st_g);
    h[0].push(st_d);
    h[0].push(nop());
    h[0].push(ld_b);
    h[0].push(op_x);

    // hart 1 E in r - 1 or r, squashed one cycle later, then F
    op_e = store(e, $urandom_range(0, 1), 0);
    op_e.squash_at = 1;
    op_f = ($urandom_range(0, 1) == 0) ? mk(CRW_OP_LW, f) : store(f, 0, 0);
    for (longint t = crw_log::now + 1; t < r - 1 + late_e; t++) h[1].push(nop());
    h[1].push(op_e);
    h[1].push(op_f);

    // AXI writes queued a few cycles ahead, so that their data beats meet r
    // and r + 1, and more bursts queued after r - 2, offered from r
    offset = crw_log::now - dma.master.cycle;
    while (crw_log::now < r - 4 - lead) step();
    for (int i = 0; i < 3; i++) begin
      dma.write_word(noise_word(n, b, b1), $urandom());
      bursts.push_back(dma.master.last_burst);
    end
    while (crw_log::now < r - 2) step();
    expect_true(crw_log::now == r - 2, "reset requested too late for its cycle", 0, 0,
                $sformatf("cycle %0d", r - 2), $sformatf("cycle %0d", crw_log::now));

    // CSR requests presented in r or r + 1, a PMP read by one hart and an
    // ECC read by the other
    csr_hart = $urandom_range(0, 1);
    fork
      begin
        if (csr_late) @(h[0].vif.cb);
        h[csr_hart].csr_check(CRW_CSR_PMPADDR0 + 12'($urandom_range(0, 15)));
      end
      begin
        bit [31:0] value;
        bit        error;
        if (!csr_late) @(h[0].vif.cb);
        h[1 - csr_hart].csr_access(0, CRW_CSR_ECCCTL + 12'($urandom_range(0, 5)), 0, value, error);
      end
    join_none

    crw_reset_ctl::late       = 1;
    crw_reset_ctl::hold       = 4 + $urandom_range(0, 3);
    crw_reset_ctl::assert_req = 1;
    for (int i = 0; i < writes; i++) begin
      dma.write_word(noise_word(n, b, b1), $urandom());
      bursts.push_back(dma.master.last_burst);
    end
    for (int i = 0; i < reads; i++) begin
      dma.master.start_read(noise_word(n, b, b1), 0, 2, CRW_AXI_INCR);
      bursts.push_back(dma.master.last_burst);
    end

    while (!env.in_reset) env.cycles(1);
    expect_true(env.reset_cycle == r, "reset not in the intended cycle", 0, 0, $sformatf("cycle %0d", r),
                $sformatf("cycle %0d", env.reset_cycle));
    while (crw_log::now < r + 2) step();

    // pending ops stay out, and one access per port is queued for the
    // first cycle after reset
    h[0].prog.delete();
    h[1].prog.delete();
    first[0] = mk(CRW_OP_LW, bw);
    first[1] = mk(CRW_OP_LW, a);
    h[0].push(first[0]);
    h[1].push(first[1]);
    env.axi.offer_at_release = 1;
    dma.master.start_read({c[31:2], 2'b00}, 0, 2, CRW_AXI_INCR);
    first_read = dma.master.last_burst;
    while (env.in_reset) env.cycles(1);
    h[0].wait_done(first[0]);
    h[1].wait_done(first[1]);
    env.axi.wait_burst(first_read);
    env.axi.offer_at_release = 0;
    crw_log::checks++;
    if (first_read.aborted || first_read.addr_cycle - env.axi.reset_cycle > 3)
      crw_log::fail("first AXI request after reset", CRW_DMA, first_read.id, "axi-read", first_read.addr,
                    "accepted by the third cycle", first_read.aborted ? "aborted" :
                    $sformatf("cycle %0d", first_read.addr_cycle - env.axi.reset_cycle));
    for (int k = 0; k < 2; k++) begin
      crw_log::checks++;
      if (h[k].first_accept_wait < 0 || h[k].first_accept_wait > 3)
        crw_log::fail("first request after reset", k, 0, "-", 0, "accepted by the third cycle",
                      $sformatf("cycle %0d", h[k].first_accept_wait));
    end
    wait_quiet();
    env.axi.wait_idle();
    crw_reset_ctl::late = 0;

    // the case itself, as the ports showed it
    check_op("store A not committed in r - 1", st_a, st_a.committed && st_a.t_commit == r - 1,
             $sformatf("cycle %0d", r - 1), st_a.committed ? $sformatf("cycle %0d", st_a.t_commit) : "none");
    check_op("load B not taken in r", ld_b, ld_b.issued && ld_b.t_issue == r, $sformatf("cycle %0d", r),
             ld_b.issued ? $sformatf("cycle %0d", ld_b.t_issue) : "not taken");
    check_op("store C not committed in its cycle", st_c, st_c.committed && st_c.t_commit == r - 1 + place,
             $sformatf("cycle %0d", r - 1 + place),
             st_c.committed ? $sformatf("cycle %0d", st_c.t_commit) : "none");
    check_op("store D data not taken in r", st_d, st_d.data_sent && st_d.t_data == r, $sformatf("cycle %0d", r),
             st_d.data_sent ? $sformatf("cycle %0d", st_d.t_data) : "none");
    if (st_a.committed && st_a.t_commit == r - 1 && ld_b.issued && ld_b.t_issue == r) hit_case++;
    foreach (bursts[i]) begin
      crw_axi_burst k = bursts[i];
      int           channel = k.is_write ? 0 : 2;
      if (k.addr_done && k.addr_cycle + offset >= r && k.addr_cycle + offset <= r + 1)
        axi_taken[channel][k.addr_cycle + offset - r]++;
      foreach (k.w_cycle[j])
        if (k.w_cycle[j] + offset >= r && k.w_cycle[j] + offset <= r + 1) axi_taken[1][k.w_cycle[j] + offset - r]++;
    end

    // exact words
    known[a] = st_a.sdata;
    check_word_everywhere("store A waiting behind load B not written in r + 1", a, known[a]);
    check_word_everywhere("row of load B written", bw, known[bw]);
    case (place)
      0:       when = "r - 1";
      1:       when = "r";
      default: when = "r + 1";
    endcase
    expected = (place < 2) ? st_c.sdata : known[c];
    known[c] = expected;
    check_word_everywhere($sformatf("store C committed in %s", when), c, expected);
    dropped = '{d, x, e, f};
    foreach (dropped[i]) check_word_everywhere("store not granted by r + 1 written", dropped[i], known[dropped[i]]);
    for (int row = 0; row < ROWS; row++) begin
      for (int bank = 0; bank < CRW_NUM_BANKS; bank++) begin
        bit [31:0] w = word_at(n, row, bank);
        crw_op     o;
        if (w == g) continue;
        o = mk(CRW_OP_LW, w);
        h[(row + bank) % 2].exec(o);
        check_value("word read back after reset", (row + bank) % 2, o, known[w], o.rdata);
      end
    end
    rows = '{row_a, row_b};
    foreach (rows[i]) begin
      int row = rows[i];
      if (row > 0) check_word_everywhere("neighbour row kept", word_at(n, row - 1, b), known[word_at(n, row - 1, b)]);
      if (row < ROWS - 1)
        check_word_everywhere("neighbour row kept", word_at(n, row + 1, b), known[word_at(n, row + 1, b)]);
    end

    // G and the DMA words, judged by the model
    loose.push_back(g);
    for (int i = 0; i < 64; i++) loose.push_back(NOISE + n * 256 + 4 * i);
    foreach (loose[i]) h[i % 2].push(mk(CRW_OP_LW, loose[i]));
    wait_quiet();
    loose.delete();
    known.delete();
    crw_log::note($sformatf("round %0d: bank %0d rows %0d and %0d, C at bank %0d committed in %s, r %0d", n, b,
                            row_a, row_b, b1, when, r));
  endtask

  function bit [31:0] noise_word(int n, int b, int b1);
    bit [31:0] w;
    do w = NOISE + n * 256 + 4 * $urandom_range(0, 63); while (w[4:2] == b || w[4:2] == b1);
    return w;
  endfunction

  // Transfers of both harts in r and r + 1
  task automatic watch_ports();
    forever begin
      step();
      if (crw_log::now < round_r || crw_log::now > round_r + 1) continue;
      for (int k = 0; k < 2; k++) begin
        int         i = int'(crw_log::now - round_r);
        logic [4:0] seen;
        seen = {h[k].vif.cb.req_valid & h[k].vif.cb.req_ready, h[k].vif.cb.sd_valid, h[k].vif.cb.cmt_valid,
                h[k].vif.cb.sq_valid, h[k].vif.cb.csr_req_valid & h[k].vif.cb.csr_req_ready};
        for (int kind = 0; kind < 5; kind++) if (seen[4 - kind] === 1'b1) port_taken[k][kind][i]++;
      end
    end
  endtask

  virtual task body();
    fork watch_ports(); join_none
    for (int n = 0; n < ROUNDS; n++) round(n);
    crw_log::note($sformatf("store waiting behind a load granted in r: %0d of %0d rounds", hit_case, ROUNDS));
    crw_log::note($sformatf("AXI handshakes in r and r + 1: AW %0d and %0d, W %0d and %0d, AR %0d and %0d",
                            axi_taken[0][0], axi_taken[0][1], axi_taken[1][0], axi_taken[1][1], axi_taken[2][0],
                            axi_taken[2][1]));
    foreach (port_taken[k, kind]) begin
      string names[5] = '{"requests", "store data", "commits", "squashes", "CSR requests"};
      crw_log::note($sformatf("hart %0d %s in r and r + 1: %0d and %0d", k, names[kind], port_taken[k][kind][0],
                              port_taken[k][kind][1]));
    end
    foreach (port_taken[k, kind, i]) begin
      // hart 0 never squashes in r, which would withdraw the load B
      if (k == 0 && kind == 3 && i == 0) continue;
      // the CSR requests of both harts together cover r and r + 1
      if (kind == 4) continue;
      expect_true(port_taken[k][kind][i] > 0, "transfer kind missing in r or r + 1", k, 0,
                  $sformatf("kind %0d in cycle r + %0d", kind, i), "none");
    end
    for (int i = 0; i < 2; i++)
      expect_true(port_taken[0][4][i] + port_taken[1][4][i] > 0, "no CSR request taken in r or r + 1", 0, 0,
                  $sformatf("cycle r + %0d", i), "none");
    foreach (axi_taken[i, j])
      expect_true(axi_taken[i][j] > 0, "no AXI handshake in r or r + 1", CRW_DMA, 0, $sformatf("channel %0d cycle r + %0d", i, j),
                  "none");
    expect_true(hit_case == ROUNDS, "late reset case not reached in every round", 0, 0, $sformatf("%0d", ROUNDS),
                $sformatf("%0d", hit_case));
  endtask
endclass

// ---------------------------------------------------------------- reset with a request
// Hart k holds eight stores that have answered and are never committed, so
// every store-buffer slot is taken, and a load that has answered. Its
// request channel idles with that load on the payload, and ready is high
// because a load-queue entry is free. In cycle r the hart raises valid with
// a store, and rst_ni falls in that same instant. The store needs a free
// slot, so ready falls with it and stays low through r + 1 while the hart
// holds the store. The eight stores are dropped by reset, and every word
// keeps the value it held before them. The rounds take both harts, each
// with the other hart, the DMA port, both or neither busy in their own
// regions, and each port presents an access in the first cycle after reset.
class crw_test_reset_with_request extends crw_test_gaps;
  localparam bit [31:0] AREA      = 32'h0000_9000;
  localparam int        ROWS      = 16;
  localparam int        SLOTS     = 8;
  localparam int        NO_COMMIT = 1000000;

  bit [31:0] known[bit [31:0]];
  bit        stop;
  int        hits;
  int        rounds;
  realtime   ready_change[2];
  realtime   fall = -1.0;

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] word_at(int n, int row, int bank);
    return AREA + n * ROWS * 32 + row * 32 + bank * 4;
  endfunction

  function bit [31:0] changed(bit [31:0] addr);
    bit [31:0] value = $urandom();
    return (value == known[addr]) ? ~value : value;
  endfunction

  task automatic step();
    @(h[0].vif.cb);
    #0.5;
  endtask

  // ------------------------------------------------------------ port watch
  task automatic watch_ready(int k);
    forever begin
      @(h[k].vif.req_ready);
      ready_change[k] = $realtime;
      if (crw_log::trace)
        $display("crw_tb: trace h%0d req_ready %b at %0.3f ns, valid %b op %s tag %0d", k, h[k].vif.req_ready, $realtime,
                 h[k].vif.req_valid, crw_op_name(h[k].vif.req_op), h[k].vif.req_tag);
    end
  endtask

  task automatic watch_fall();
    forever begin
      @(negedge h[0].vif.rst_ni);
      fall = $realtime;
    end
  endtask

  // ------------------------------------------------------------ traffic elsewhere
  task automatic hart_noise(int k);
    bit [31:0] base = k ? CRW_TB_PRIV1 : CRW_TB_PRIV0;
    while (!stop) begin
      if (h[k].prog.size() < 4) begin
        int first = h[k].prog.size();
        random_ops(k, base, 1024, 4, 40, 0, 0, 10);
        for (int i = first; i < h[k].prog.size(); i++)
          if (crw_is_store(h[k].prog[i].op))
            h[k].prog[i].sdata = model.fresh_value(h[k].prog[i].addr, crw_size(h[k].prog[i].op));
      end
      @(h[k].vif.cb);
    end
  endtask

  task automatic dma_noise();
    while (!stop) begin
      if (dma.pending() < 4) dma.random_burst(CRW_TB_DMA, 1024, 0);
      env.cycles($urandom_range(0, 3));
    end
  endtask

  // ------------------------------------------------------------ one round
  task automatic round(int n, int k, bit other_busy, bit dma_busy);
    int           other = 1 - k;
    bit [31:0]    st_addr[SLOTS];
    bit [31:0]    ld_addr = word_at(n, $urandom_range(8, 11), $urandom_range(0, CRW_NUM_BANKS - 1));
    bit [31:0]    sw_addr = word_at(n, $urandom_range(12, 15), $urandom_range(0, CRW_NUM_BANKS - 1));
    crw_op        stores[SLOTS];
    crw_op        lw;
    crw_op        sw;
    crw_op        first[2];
    crw_axi_burst first_read;
    longint       r;
    logic         valid_seen[3];
    logic [4:0]   op_seen[3];
    logic         ready_seen[3];
    bit [31:0]    checked[$];
    bit           reached;

    // known contents, store buffer of hart k empty
    for (int row = 0; row < ROWS; row++) begin
      for (int bank = 0; bank < CRW_NUM_BANKS; bank++) begin
        bit [31:0] a = word_at(n, row, bank);
        known[a] = $urandom();
        h[k].push(mk(CRW_OP_SW, a, known[a]));
      end
    end
    drain(k);
    stop = 0;
    if (other_busy) fork hart_noise(other); join_none
    if (dma_busy) fork dma_noise(); join_none
    env.cycles($urandom_range(4, 12));

    // eight stores answered and held uncommitted, then the load
    h[k].gap_pct = 0;
    for (int i = 0; i < SLOTS; i++) begin
      st_addr[i] = word_at(n, i, $urandom_range(0, CRW_NUM_BANKS - 1));
      stores[i] = mk(CRW_OP_SW, st_addr[i], changed(st_addr[i]));
      stores[i].data_delay   = 0;
      stores[i].commit_delay = NO_COMMIT;
      h[k].push(stores[i]);
    end
    lw = mk(CRW_OP_LW, ld_addr);
    h[k].push(lw);
    while (!lw.answered) step();
    env.cycles($urandom_range(2, 5));
    #0.5;
    foreach (stores[i])
      check_op("store not answered and held uncommitted before the reset", stores[i],
               stores[i].answered && !stores[i].rsp_fault && !stores[i].committed && stores[i].data_sent,
               "answered, data given, not committed", stores[i].committed ? "committed" : "other");
    check_value("load before the reset", k, lw, known[ld_addr], lw.rsp_data);
    expect_true(h[k].pending == null && h[k].prog.size() == 0 && h[k].inflight.size() == SLOTS + 1,
                "hart under test not idle with its stores held", k, 0, "nine ops answered, none presented",
                $sformatf("%0d in flight, %0d queued", h[k].inflight.size(), h[k].prog.size()));

    // reset requested after the edge of r - 2, so rst_ni falls 1 ns after
    // the edge that starts r, when the hart presents the store. The traffic
    // elsewhere queues nothing more, so what it has queued runs on in r and
    // r + 1 and the first AXI read after reset meets no burst ahead of it.
    r = crw_log::now + 2;
    stop = 1;
    crw_reset_ctl::with_inputs = 1;
    crw_reset_ctl::hold        = 4 + $urandom_range(0, 3);
    crw_reset_ctl::assert_req  = 1;
    #1;
    valid_seen[0] = h[k].vif.req_valid;
    op_seen[0]    = h[k].vif.req_op;
    ready_seen[0] = h[k].vif.req_ready;

    step();
    sw = mk(CRW_OP_SW, sw_addr, changed(sw_addr));
    sw.data_delay = 0;
    h[k].push(sw);
    #1;
    valid_seen[1] = h[k].vif.req_valid;
    op_seen[1]    = h[k].vif.req_op;
    ready_seen[1] = h[k].vif.req_ready;
    reached = fall == $realtime - 0.5 && ready_change[k] == fall;

    step();
    #1;
    valid_seen[2] = h[k].vif.req_valid;
    op_seen[2]    = h[k].vif.req_op;
    ready_seen[2] = h[k].vif.req_ready;

    while (!env.in_reset) env.cycles(1);
    expect_true(env.reset_cycle == r, "reset not in the intended cycle", k, 0, $sformatf("cycle %0d", r),
                $sformatf("cycle %0d", env.reset_cycle));
    while (crw_log::now < r + 2) step();

    // the case as the ports showed it
    expect_true(valid_seen[0] === 1'b0 && op_seen[0] === CRW_OP_LW && ready_seen[0] === 1'b1,
                "idle channel with a load on the payload not ready in r - 1", k, ld_addr,
                "valid 0, lw, ready 1", $sformatf("valid %b op %h ready %b", valid_seen[0], op_seen[0], ready_seen[0]));
    expect_true(valid_seen[1] === 1'b1 && op_seen[1] === CRW_OP_SW && ready_seen[1] === 1'b0,
                "store with every slot taken ready in r", k, sw_addr, "valid 1, sw, ready 0",
                $sformatf("valid %b op %h ready %b", valid_seen[1], op_seen[1], ready_seen[1]));
    expect_true(valid_seen[2] === 1'b1 && op_seen[2] === CRW_OP_SW && ready_seen[2] === 1'b0,
                "store with every slot taken ready in r + 1", k, sw_addr, "valid 1, sw, ready 0",
                $sformatf("valid %b op %h ready %b", valid_seen[2], op_seen[2], ready_seen[2]));
    expect_true(reached, "ready did not fall in the instant of the fall of rst_ni", k, sw_addr,
                $sformatf("both at %0.2f ns", fall), $sformatf("ready moved at %0.2f ns", ready_change[k]));
    check_op("store accepted with every slot taken", sw, !sw.issued, "not accepted in r or r + 1", "accepted");
    foreach (stores[i])
      check_op("held store committed before the reset", stores[i], !stores[i].committed, "not committed",
               "committed");
    if (reached) hits++;

    // one access per port queued for the first cycle after reset
    h[0].prog.delete();
    h[1].prog.delete();
    first[k]     = mk(CRW_OP_LW, st_addr[0]);
    first[other] = mk(CRW_OP_LW, st_addr[1]);
    h[0].push(first[0]);
    h[1].push(first[1]);
    env.axi.offer_at_release = 1;
    dma.master.start_read({st_addr[2][31:3], 3'b000}, 0, 3, CRW_AXI_INCR);
    first_read = dma.master.last_burst;
    fork
      h[k].csr_check(CRW_CSR_PMPCFG0);
    join_none
    while (env.in_reset) env.cycles(1);
    h[0].wait_done(first[0]);
    h[1].wait_done(first[1]);
    env.axi.wait_burst(first_read);
    env.axi.offer_at_release = 0;
    for (int j = 0; j < 2; j++) begin
      check_op("first request after reset not accepted in the third cycle", first[j], h[j].first_accept_wait == 3,
               "third cycle", $sformatf("cycle %0d", h[j].first_accept_wait));
      check_value("first load after reset", j, first[j], known[first[j].addr], first[j].rdata);
    end
    crw_log::checks++;
    if (first_read.aborted || first_read.addr_cycle - env.axi.reset_cycle > 3
        || first_read.data.size() == 0 || first_read.data[0][32 * st_addr[2][2] +: 32] !== known[st_addr[2]])
      crw_log::fail("first AXI read after reset", CRW_DMA, first_read.id, "axi-read", st_addr[2],
                    $sformatf("0x%08h by the third cycle", known[st_addr[2]]),
                    first_read.aborted || first_read.data.size() == 0 ? "aborted" :
                    $sformatf("0x%08h in cycle %0d", first_read.data[0][32 * st_addr[2][2] +: 32],
                              first_read.addr_cycle - env.axi.reset_cycle));
    wait_quiet();
    env.axi.wait_idle();

    // every word of the round, the dropped ones among them, compared exactly
    foreach (st_addr[i]) checked.push_back(st_addr[i]);
    checked.push_back(ld_addr);
    checked.push_back(sw_addr);
    foreach (checked[i]) check_word_everywhere("word changed by a store dropped at reset", checked[i], known[checked[i]]);
    for (int row = 0; row < ROWS; row++) begin
      for (int bank = 0; bank < CRW_NUM_BANKS; bank++) begin
        bit [31:0] a = word_at(n, row, bank);
        crw_op     o = mk(CRW_OP_LW, a);
        h[(row + bank) % 2].exec(o);
        check_value("word read back after reset", (row + bank) % 2, o, known[a], o.rdata);
      end
    end
    known.delete();
    rounds++;
    crw_log::note($sformatf("round %0d: hart %0d, other hart %s, DMA %s, r %0d, ready fell with the fall of rst_ni: %s",
                            n, k, other_busy ? "busy" : "idle", dma_busy ? "busy" : "idle", r, reached ? "yes" : "no"));
  endtask

  virtual task body();
    int order[8];
    preload(0, CRW_TB_PRIV0, 1024);
    preload(1, CRW_TB_PRIV1, 1024);
    preload(0, CRW_TB_DMA, 1024);
    wait_quiet();

    // The AXI master starts counting edges at its first burst. Started
    // inside a reset, it would take that reset for a new one and abort the
    // read queued for the first cycle after it.
    dma.master.start_read(CRW_TB_DMA, 0, 3, CRW_AXI_INCR);
    env.axi.wait_burst(dma.master.last_burst);
    foreach (order[i]) order[i] = i;
    order.shuffle();
    fork
      watch_ready(0);
      watch_ready(1);
      watch_fall();
    join_none
    foreach (order[i]) round(i, order[i] % 2, order[i] / 2 % 2, order[i] / 4);
    crw_reset_ctl::with_inputs = 0;
    expect_true(hits == rounds, "case not reached in every round", 0, 0, $sformatf("%0d", rounds),
                $sformatf("%0d", hits));
  endtask
endclass
