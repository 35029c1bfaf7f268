// ============================================================================
// crw_tests_reset.svh : reset asserted late in a cycle under traffic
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
