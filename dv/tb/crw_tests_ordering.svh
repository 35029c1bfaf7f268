// ============================================================================
// crw_tests_ordering.svh : PMP, fence, atomic and load order tests
// ============================================================================

// ---------------------------------------------------------------- PMP faults
class crw_test_pmp extends crw_test;
  localparam bit [11:0] UNMAPPED[6] = '{12'h39f, 12'h3f0, 12'h746, 12'h748, 12'h756, 12'h7bf};

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] napot(bit [31:0] base, int bytes);
    return (base >> 2) | ((bytes >> 3) - 1);
  endfunction

  task automatic setup_pmp(int hart);
    // entry 0: NAPOT 1 KiB read only, entry 1: TOR up to 0x5800 read-write,
    // entry 2: TOR up to 0x5c00 no access, entry 3: NA4 locked without access,
    // entry 4: TOR up to 0x7000 read-write
    h[hart].csr_write(CRW_CSR_PMPADDR0, napot(CRW_TB_PMP, 1024));
    h[hart].csr_write(CRW_CSR_PMPADDR0 + 1, 32'h5800 >> 2);
    h[hart].csr_write(CRW_CSR_PMPADDR0 + 2, 32'h5c00 >> 2);
    h[hart].csr_write(CRW_CSR_PMPADDR0 + 3, 32'h6004 >> 2);
    h[hart].csr_write(CRW_CSR_PMPADDR0 + 4, 32'h7000 >> 2);
    h[hart].csr_write(CRW_CSR_PMPCFG0, {8'h08, 8'h08, 8'h0b, 8'h19});
    h[hart].csr_write(CRW_CSR_PMPCFG0 + 1, {24'h0, 8'h0b});
    h[hart].csr_write(CRW_CSR_PMPCFG0 + 0, {8'h90, 8'h08, 8'h0b, 8'h19});
    // writes to the locked entry are ignored
    h[hart].csr_write(CRW_CSR_PMPADDR0 + 3, 32'h1234);
    h[hart].csr_write(CRW_CSR_PMPCFG0, {8'h0f, 8'h08, 8'h0b, 8'h19});
    // the reserved R=0 W=1 form reads back without W
    h[hart].csr_write(CRW_CSR_PMPCFG0 + 3, {8'h00, 8'h00, 8'h00, 8'h02});
    for (int i = 0; i < 16; i++) h[hart].csr_check(CRW_CSR_PMPADDR0 + i);
    for (int i = 0; i < 4; i++) h[hart].csr_check(CRW_CSR_PMPCFG0 + i);
    foreach (UNMAPPED[n]) begin
      bit [31:0] rdata;
      bit        error;
      h[hart].csr_access(0, UNMAPPED[n], 0, rdata, error);
      expect_true(error == !model.pmp[hart].csr_known(UNMAPPED[n]), "CSR error response", hart,
                  {20'd0, UNMAPPED[n]}, model.pmp[hart].csr_known(UNMAPPED[n]) ? "no error" : "error",
                  error ? "error" : "no error");
    end
  endtask

  task automatic probe(int hart, bit priv, bit [4:0] op, bit [31:0] addr);
    crw_op o = mk(op, addr, $urandom());
    o.priv = priv;
    h[hart].push(o);
  endtask

  virtual task body();
    bit [4:0] ops[9] = '{CRW_OP_LW, CRW_OP_LH, CRW_OP_LBU, CRW_OP_SW, CRW_OP_SH, CRW_OP_SB,
                        CRW_OP_LR, CRW_OP_SC, CRW_OP_AMOOR};
    for (int hart = 0; hart < 2; hart++) preload(hart, CRW_TB_PMP + 32'h1000 * hart, 32'h1000);
    wait_quiet();
    setup_pmp(0);
    setup_pmp(1);

    // the upper word alone is denied, across a bank and a region boundary
    for (int hart = 0; hart < 2; hart++) begin
      probe(hart, CRW_PRIV_U, CRW_OP_LW, 32'h57fe);
      probe(hart, CRW_PRIV_U, CRW_OP_SW, 32'h57fd);
      probe(hart, CRW_PRIV_U, CRW_OP_LH, 32'h57ff);
      probe(hart, CRW_PRIV_M, CRW_OP_LW, 32'h6002);
      probe(hart, CRW_PRIV_M, CRW_OP_SW, 32'h6001);
      probe(hart, CRW_PRIV_M, CRW_OP_LW, 32'h5ffe);
      probe(hart, CRW_PRIV_U, CRW_OP_LW, 32'h53fe);
      probe(hart, CRW_PRIV_U, CRW_OP_LR, 32'h5402);
      probe(hart, CRW_PRIV_U, CRW_OP_AMOADD, 32'h5001);
      probe(hart, CRW_PRIV_U, CRW_OP_SC, 32'h5006);
      probe(hart, CRW_PRIV_M, CRW_OP_LR, 32'h2_0002);
      probe(hart, CRW_PRIV_M, CRW_OP_AMOSWAP, 32'h2_0000);
      probe(hart, CRW_PRIV_U, CRW_OP_LW, 32'h0000_0100);
      h[hart].wait_quiet();
    end

    // random accesses in both modes around the regions
    for (int i = 0; i < 600; i++) begin
      int        hart = i % 2;
      bit [4:0]  op   = ops[$urandom_range(0, 8)];
      bit [31:0] a    = 32'h5000 + $urandom_range(0, 32'h1ff0);
      if (crw_is_atomic(op) && $urandom_range(0, 7) != 0) a[1:0] = 0;
      probe(hart, $urandom_range(0, 1), op, a);
    end
    wait_quiet();
  endtask
endclass

// ---------------------------------------------------------------- fences
class crw_test_fence extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic poll(int hart, bit [31:0] addr, bit [31:0] value);
    crw_op o;
    int    n = 0;
    do begin
      o = mk(CRW_OP_LW, addr);
      h[hart].exec(o);
      n++;
    end while (o.rdata != value && n < 5000);
    expect_true(o.rdata == value, "flag never seen", hart, addr);
  endtask

  virtual task body();
    bit [3:0]  sets[6][2] = '{'{4'b0001, 4'b0001}, '{4'b0010, 4'b0010}, '{4'b0011, 4'b0011},
                              '{4'b0001, 4'b0010}, '{4'b0010, 4'b0001}, '{4'b1111, 4'b1111}};
    bit [31:0] data = CRW_TB_SHARED + 32'h100;
    bit [31:0] flag = CRW_TB_SHARED + 32'h204;
    preload(0, CRW_TB_SHARED, 2048);
    wait_quiet();

    // every pred and succ pair behind slowly committed stores
    for (int v = 0; v < 7; v++) begin
      for (int i = 0; i < 6; i++) begin
        crw_op s = mk(CRW_OP_SW, CRW_TB_SHARED + 8 * i + 64 * v, $urandom());
        s.commit_delay = 3;
        h[0].push(s);
        h[1].push(mk(CRW_OP_LW, CRW_TB_SHARED + 8 * i + 64 * v));
      end
      if (v == 6) h[0].push(mk(CRW_OP_FENCE_TSO, 0));
      else h[0].push(fence(sets[v][0], sets[v][1]));
      h[0].push(mk(CRW_OP_LW, CRW_TB_SHARED + 64 * v));
      h[0].push(mk(CRW_OP_SW, CRW_TB_SHARED + 64 * v + 4, $urandom()));
      wait_quiet();
    end

    // message passing: data, fence w,w, flag; flag, fence r,r, data
    for (int round = 1; round <= 24; round++) begin
      int writer = round % 2;
      int reader = 1 - writer;
      fork
        begin
          h[writer].push(mk(CRW_OP_SW, data, round));
          h[writer].push(round % 3 == 0 ? mk(CRW_OP_FENCE_TSO, 0) : fence(4'b0011, 4'b0001));
          h[writer].push(mk(CRW_OP_SW, flag, round));
          h[writer].wait_quiet();
        end
        begin
          crw_op d = mk(CRW_OP_LW, data);
          poll(reader, flag, round);
          h[reader].push(round % 4 == 1 ? mk(CRW_OP_FENCE_TSO, 0) : fence(4'b0010, 4'b0010));
          h[reader].exec(d);
          expect_true(d.rdata == round, "message passing: stale data after fence", reader, data,
                      $sformatf("%0d", round), $sformatf("%0d", d.rdata));
        end
      join
    end

    // store buffering with full fences on both harts
    for (int round = 1; round <= 16; round++) begin
      crw_op r[2];
      bit [31:0] x = CRW_TB_SHARED + 32'h300 + 16 * round;
      bit [31:0] y = x + 4 + 32'h20;
      for (int hart = 0; hart < 2; hart++) begin
        r[hart] = mk(CRW_OP_LW, hart ? x : y);
        h[hart].push(mk(CRW_OP_SW, hart ? y : x, round));
        h[hart].push(fence(4'b0011, 4'b0011));
        h[hart].push(r[hart]);
      end
      wait_quiet();
      expect_true(r[0].rdata == round || r[1].rdata == round, "store buffering: both loads old");
    end
  endtask
endclass

// ---------------------------------------------------------------- AMO then load, DR-2
class crw_test_amo_lw extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [4:0] amos[9] = '{CRW_OP_AMOSWAP, CRW_OP_AMOADD, CRW_OP_AMOXOR, CRW_OP_AMOAND, CRW_OP_AMOOR,
                         CRW_OP_AMOMIN, CRW_OP_AMOMAX, CRW_OP_AMOMINU, CRW_OP_AMOMAXU};
    preload(0, CRW_TB_PRIV0, 512);
    wait_quiet();
    for (int i = 0; i < 72; i++) begin
      bit [31:0] a = CRW_TB_PRIV0 + 4 * i;
      crw_op     m = mk(amos[i % 9], a, (i % 3 == 0) ? 32'h8000_0000 + $urandom_range(0, 9) : $urandom());
      crw_op     l = mk(CRW_OP_LW, a);
      m.aq = i % 2;
      m.rl = (i / 2) % 2;
      h[0].push(m);
      h[0].push(l);
      h[0].push(mk(CRW_OP_LH, a + 2));
      h[0].wait_done(l);
      crw_log::checks++;
      if (!m.fault && l.rdata !== crw_amo_apply(m.op, m.rdata, m.sdata))
        crw_log::fail("load after AMO", 0, l.tag, "lw", a,
                      $sformatf("0x%08h", crw_amo_apply(m.op, m.rdata, m.sdata)), $sformatf("0x%08h", l.rdata));
    end
    wait_quiet();
  endtask
endclass

// ---------------------------------------------------------------- shared counter, amoadd against LR/SC
class crw_test_amo_lrsc_counter extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic lrsc_add(int hart, bit [31:0] addr, ref int tries);
    crw_op lr;
    crw_op sc;
    do begin
      lr = mk(CRW_OP_LR, addr);
      h[hart].exec(lr);
      sc = mk(CRW_OP_SC, addr);
      sc.sdata = lr.rdata + 1;
      h[hart].exec(sc);
      tries++;
    end while (sc.rdata != 0 && tries < 2000);
  endtask

  virtual task body();
    bit [31:0] counter = CRW_TB_SHARED + 32'h40;
    int        tries   = 0;
    crw_op     fin;
    h[0].push(mk(CRW_OP_SW, counter, 0));
    h[0].push(fence(4'b0011, 4'b0011));
    wait_quiet();
    fork
      for (int i = 0; i < 40; i++) h[0].exec(mk(CRW_OP_AMOADD, counter, 1));
      for (int i = 0; i < 40; i++) lrsc_add(1, counter, tries);
    join
    fin = mk(CRW_OP_LW, counter);
    h[0].exec(fin);
    expect_true(fin.rdata == 80, "shared counter", 0, counter, "80", $sformatf("%0d", fin.rdata));
    crw_log::note($sformatf("LR/SC attempts for 40 increments: %0d", tries));
  endtask
endclass

// ---------------------------------------------------------------- DMA write between LR and SC
class crw_test_lrsc_dma extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] g = CRW_TB_SHARED + 32'h80;
    preload(0, CRW_TB_SHARED, 256);
    wait_quiet();
    for (int round = 0; round < 8; round++) begin
      int        hart = round % 2;
      crw_op     lr   = mk(CRW_OP_LR, g + 4 * (round % 2));
      crw_op     sc   = mk(CRW_OP_SC, g + 4 * (round % 2), 32'h5c00 + round);
      crw_op     fin  = mk(CRW_OP_LW, g + 4 * (round % 2));
      bit [31:0] dv   = 32'hd0a0_0000 + round;
      h[hart].exec(lr);
      dma.write_word(g + 4 * ((round / 2) % 2), dv);
      if (round < 4) begin
        // inside the guard: the DMA write is held, the SC succeeds and the DMA lands after
        env.cycles(4);
        h[hart].exec(sc);
        env.axi.wait_idle();
        expect_true(sc.rdata == 0, "SC inside the guard failed", hart, sc.addr, "0", $sformatf("%0d", sc.rdata));
        h[hart].exec(fin);
        if ((round / 2) % 2 == round % 2)
          expect_true(fin.rdata == dv, "DMA write held by the guard lost", hart, fin.addr,
                      $sformatf("0x%08h", dv), $sformatf("0x%08h", fin.rdata));
      end else begin
        // the guard runs out first, the DMA write clears the reservation
        env.axi.wait_idle();
        h[hart].exec(sc);
        expect_true(sc.rdata == 1, "SC after a DMA write to the granule succeeded", hart, sc.addr,
                    "1", $sformatf("%0d", sc.rdata));
      end
    end
  endtask
endclass

// ---------------------------------------------------------------- DR-5: same-cycle LRs
class crw_test_lr_same_cycle extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] g        = CRW_TB_SHARED + 32'h100;
    int        together = 0;
    int        armed[2] = '{0, 0};
    preload(0, CRW_TB_SHARED, 512);
    wait_quiet();
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    for (int round = 0; round < 12; round++) begin
      crw_op lr[2];
      crw_op sc[2];
      int    turn;
      for (int hart = 0; hart < 2; hart++) begin
        lr[hart] = mk(CRW_OP_LR, g + 16 * round + 4 * hart);
        sc[hart] = mk(CRW_OP_SC, g + 16 * round + 4 * hart, 32'h1000 * (hart + 1) + round);
        sc[hart].data_delay = 0;
      end
      for (int hart = 0; hart < 2; hart++) begin
        h[hart].push(lr[hart]);
        h[hart].push(sc[hart]);
      end
      wait_quiet();
      for (int hart = 0; hart < 2; hart++) begin
        int span = sc[hart].t_rsp - lr[hart].t_issue;
        crw_log::checks++;
        if (lr[hart].t_issue != lr[1 - hart].t_issue)
          crw_log::note($sformatf("round %0d: LRs issued apart (%0d, %0d)", round, lr[0].t_issue, lr[1].t_issue));
        if (span > 40)
          crw_log::fail("LR/SC pair slow on one granule", hart, sc[hart].tag, "sc.w", sc[hart].addr,
                        "within 40 cycles", $sformatf("%0d cycles", span));
      end

      // Equal response cycles mean that the LRs were granted together, as an
      // LR answers two cycles after its grant. Each round has a fresh granule
      // without a guard or a held write, so both LRs could arm.
      if (lr[0].t_issue != lr[1].t_issue || lr[0].t_rsp != lr[1].t_rsp) continue;
      turn = together % 2;
      together++;

      // Hart 0 has the turn after reset, and the turn passes with each such
      // round. The SC of the other hart is offered while the guard of the
      // turn holder is active, so it answers after the turn holder's SC.
      crw_log::checks++;
      if (sc[turn].t_rsp < sc[1 - turn].t_rsp) armed[turn]++;
      else
        crw_log::fail("same-cycle LRs: guard not armed by the hart with the turn", 1 - turn,
                      sc[1 - turn].tag, "sc.w", sc[1 - turn].addr,
                      $sformatf("answered after hart %0d's SC (cycle %0d)", turn, sc[turn].t_rsp),
                      $sformatf("cycle %0d", sc[1 - turn].t_rsp));
    end

    crw_log::note($sformatf("LRs performed in one cycle in %0d of 12 rounds, turn held by hart 0 in %0d, hart 1 in %0d",
                            together, armed[0], armed[1]));
    expect_true(together > 0, "no round performed both LRs in one cycle", 0, g, "at least 1 round", "0 rounds");
  endtask
endclass

// ---------------------------------------------------------------- DR-6: lock hand-off
class crw_test_lock_handoff extends crw_test;
  int count;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic acquire(int hart, bit [31:0] lock);
    int spins = 0;
    forever begin
      crw_op lr = mk(CRW_OP_LR, lock);
      crw_op sc;
      lr.aq = 1;
      h[hart].exec(lr);
      spins++;
      if (spins > 4000) begin
        crw_log::fail("lock never acquired", hart, 0, "lr.w", lock, "free lock", "held");
        return;
      end
      if (lr.rdata != 0) continue;
      sc = mk(CRW_OP_SC, lock, hart + 1);
      h[hart].exec(sc);
      if (sc.rdata == 0) return;
    end
  endtask

  task automatic worker(int hart, bit [31:0] lock, bit [31:0] counter, int rounds);
    for (int i = 0; i < rounds; i++) begin
      crw_op c = mk(CRW_OP_LW, counter);
      crw_op rel;
      acquire(hart, lock);
      h[hart].exec(c);
      crw_log::checks++;
      if (c.rdata != count)
        crw_log::fail("lock: counter changed outside the lock", hart, c.tag, "lw", counter,
                      $sformatf("%0d", count), $sformatf("%0d", c.rdata));
      count = c.rdata + 1;
      h[hart].push(mk(CRW_OP_SW, counter, c.rdata + 1));
      h[hart].push(fence(4'b0011, 4'b0001));
      rel = mk(CRW_OP_SW, lock, 0);
      h[hart].exec(rel);
      env.cycles($urandom_range(0, 6));
    end
  endtask

  virtual task body();
    bit [31:0] lock    = CRW_TB_SHARED + 32'h180;
    bit [31:0] counter = CRW_TB_SHARED + 32'h1c4;
    h[0].push(mk(CRW_OP_SW, lock, 0));
    h[0].push(mk(CRW_OP_SW, counter, 0));
    h[0].push(fence(4'b0011, 4'b0011));
    wait_quiet();
    count = 0;
    fork
      worker(0, lock, counter, 20);
      worker(1, lock, counter, 20);
    join
    expect_true(count == 40, "lock hand-offs", 0, counter, "40", $sformatf("%0d", count));
  endtask
endclass

// ---------------------------------------------------------------- steady writes against an LR/SC loop
class crw_test_lrsc_steady extends crw_test;
  bit stop;
  bit use_hart;
  bit use_dma;

  function new(crw_env env, bit use_hart, bit use_dma);
    super.new(env);
    this.use_hart = use_hart;
    this.use_dma  = use_dma;
  endfunction

  virtual task body();
    bit [31:0] x     = CRW_TB_SHARED + 32'h200;
    int        tries = 0;
    longint    start;
    h[0].push(mk(CRW_OP_SW, x, 0));
    h[0].push(fence(4'b0011, 4'b0011));
    wait_quiet();
    h[1].gap_pct          = 0;
    h[1].commit_delay_max = 0;
    start = crw_log::now;
    fork
      begin
        while (!stop) begin
          crw_op s = mk(CRW_OP_SW, x + 4, $urandom());
          s.data_delay = 0;
          if (use_hart && h[1].prog.size() < 2) h[1].push(s);
          if (use_dma && dma.pending() < 2) dma.write_word(x + 4 * $urandom_range(0, 1) + 4, $urandom());
          @(h[1].vif.cb);
        end
      end
      begin
        for (int i = 0; i < 20; i++) begin
          crw_op lr;
          crw_op sc;
          do begin
            lr = mk(CRW_OP_LR, x);
            h[0].exec(lr);
            sc = mk(CRW_OP_SC, x, lr.rdata + 1);
            sc.data_delay = 0;
            h[0].exec(sc);
            tries++;
          end while (sc.rdata != 0 && tries < 400);
        end
        stop = 1;
      end
    join
    wait_quiet();
    begin
      crw_op fin = mk(CRW_OP_LW, x);
      h[0].exec(fin);
      expect_true(fin.rdata == 20, "LR/SC loop under steady writes", 0, x, "20", $sformatf("%0d", fin.rdata));
    end
    crw_log::note($sformatf("20 increments took %0d attempts and %0d cycles", tries, crw_log::now - start));
  endtask
endclass

// ---------------------------------------------------------------- full store buffer, FENCE and AMO.rl
class crw_test_full_stb extends crw_test;
  bit stop;

  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = 5;
    preload(0, CRW_TB_SHARED, 2048);
    wait_quiet();
    fork
      begin
        h[1].gap_pct = 0;
        while (!stop) begin
          if (h[1].prog.size() < 4) h[1].push(mk(CRW_OP_LW, CRW_TB_SHARED + 32 * $urandom_range(0, 63) + 4 * bank));
          if (dma.pending() < 3) dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
          @(h[1].vif.cb);
        end
      end
      begin
        for (int round = 0; round < 10; round++) begin
          crw_op amo = mk(CRW_OP_AMOADD, CRW_TB_SHARED + 32 * (round + 40) + 4 * bank, 7);
          crw_op l;
          amo.rl = 1;
          amo.aq = round % 2;
          for (int i = 0; i < 10; i++) begin
            crw_op s = mk(CRW_OP_SW, CRW_TB_SHARED + 32 * (i + 16 * (round % 2)) + 4 * bank, $urandom());
            s.commit_delay = 0;
            h[0].push(s);
          end
          h[0].push(round % 3 == 2 ? mk(CRW_OP_FENCE_TSO, 0) : fence(4'b0011, 4'b0011));
          h[0].push(amo);
          l = mk(CRW_OP_LW, amo.addr);
          h[0].push(l);
          h[0].wait_done(l);
          expect_true(l.rdata == amo.rdata + 7, "load after AMO.rl", 0, l.addr,
                      $sformatf("0x%08h", amo.rdata + 7), $sformatf("0x%08h", l.rdata));
        end
        stop = 1;
      end
    join
    wait_quiet();
  endtask
endclass

// ---------------------------------------------------------------- AMOs at a bank under other traffic
// Each phase adds one source of traffic at the bank of the AMOs, and every
// AMO is followed by a load of its word from the same hart.
class crw_test_amo_contention extends crw_test;
  bit stop;
  int phase;

  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = 3;
    preload(0, CRW_TB_PRIV0, 2048);
    preload(1, CRW_TB_PRIV1, 2048);
    wait_quiet();
    for (phase = 0; phase < 4; phase++) begin
      int errors_before = crw_log::errors;
      stop = 0;
      fork
        begin
          while (!stop) begin
            if ((phase == 1 || phase == 3) && dma.pending() < 6)
              dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
            if ((phase == 2 || phase == 3) && h[0].prog.size() < 3) begin
              crw_op o = $urandom_range(0, 1) ? mk(CRW_OP_SW, CRW_TB_PRIV0 + 32 * $urandom_range(0, 63) + 4 * bank, $urandom())
                                              : mk(CRW_OP_LW, CRW_TB_PRIV0 + 32 * $urandom_range(0, 63) + 4 * bank);
              h[0].push(o);
            end
            @(h[0].vif.cb);
          end
        end
        begin
          for (int i = 0; i < 60; i++) begin
            bit [31:0] a = CRW_TB_PRIV1 + 32 * (i % 8) + 4 * bank;
            crw_op     m = mk(CRW_OP_AMOADD, a, 1);
            crw_op     l = mk(CRW_OP_LW, a);
            h[1].push(m);
            if (i % 2) h[1].push(l);
            h[1].wait_done(m);
            env.cycles($urandom_range(0, 8));
          end
          h[1].wait_quiet();
          stop = 1;
        end
      join
      wait_quiet();
      crw_log::note($sformatf("phase %0d (%s): %0d errors", phase,
                              phase == 0 ? "alone" : phase == 1 ? "DMA writes" : phase == 2 ? "other hart" : "both",
                              crw_log::errors - errors_before));
    end
  endtask
endclass

// ---------------------------------------------------------------- denied loads at a busy bank
// U-mode loads with no PMP entry are denied. They are issued alone, then
// while the other hart loads from the same bank every cycle.
class crw_test_fault_busy_bank extends crw_test;
  bit stop;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic denied_loads(int phase);
    int late = 0;
    for (int i = 0; i < 200; i++) begin
      crw_op o = mk(i % 2 ? CRW_OP_LW : CRW_OP_LBU, CRW_TB_SHARED + 32 * (i % 64) + 4 * 2);
      o.priv = CRW_PRIV_U;
      h[1].exec(o);
      if (o.t_rsp - o.t_issue != 2) late++;
    end
    crw_log::note($sformatf("phase %0d: %0d of 200 denied loads answered after C2", phase, late));
  endtask

  virtual task body();
    preload(0, CRW_TB_SHARED, 2048);
    wait_quiet();
    denied_loads(0);
    fork
      begin
        h[0].gap_pct = 0;
        while (!stop) begin
          if (h[0].prog.size() < 3) h[0].push(mk(CRW_OP_LW, CRW_TB_SHARED + 32 * $urandom_range(0, 63) + 4 * 2));
          @(h[0].vif.cb);
        end
      end
      begin
        denied_loads(1);
        stop = 1;
      end
    join
    wait_quiet();
  endtask
endclass

// ---------------------------------------------------------------- CoRR with a split younger load
// Hart 0 issues a byte store whose data is held back, an older word load
// that overlaps it and so waits for the data, and a split word load that
// shares one halfword with the older load but not the stored byte. Hart 1
// rewrites that halfword while the older load waits. The write time is swept
// and the shared halfword is taken from the upper and from the lower word of
// the split load.
class crw_test_corr_split_load extends crw_test;
  localparam int        DATA_HOLD  = 20;
  localparam int        LAST_DELAY = 18;
  localparam bit [31:0] BASE       = CRW_TB_SHARED + 32'h600;

  int in_window[2];
  int newer_seen[2];

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic round(int n, bit upper, int delay);
    bit [31:0] lower_word = BASE + 64 * n + 4 * (n % 8);
    bit [31:0] upper_word = lower_word + 4;
    bit [31:0] shared     = upper ? upper_word : lower_word + 2;
    bit [31:0] old_lower  = $urandom();
    bit [31:0] old_upper  = $urandom();
    bit [15:0] old_half   = upper ? old_upper[15:0] : old_lower[31:16];
    bit [15:0] new_half   = ~old_half;
    bit [15:0] older_half;
    bit [15:0] younger_half;
    crw_op     st;
    crw_op     older;
    crw_op     younger;
    crw_op     write;

    // known old values, written by hart 1 and performed
    h[1].push(mk(CRW_OP_SW, lower_word, old_lower));
    h[1].push(mk(CRW_OP_SW, upper_word, old_upper));
    h[1].push(fence(4'b0011, 4'b0011));
    wait_quiet();

    // the stored byte lies in the older load only
    st      = mk(CRW_OP_SB, upper ? upper_word + 3 : lower_word, $urandom_range(0, 255));
    older   = mk(CRW_OP_LW, upper ? upper_word : lower_word);
    younger = mk(CRW_OP_LW, upper_word - 2);
    write   = mk(CRW_OP_SH, shared, new_half);
    st.data_delay      = DATA_HOLD;
    st.commit_delay    = 0;
    write.data_delay   = 0;
    write.commit_delay = 0;

    h[0].push(st);
    h[0].push(older);
    h[0].push(younger);
    repeat (delay) h[1].push(nop());
    h[1].push(write);
    wait_quiet();

    // the older load waits for the store data
    expect_true(older.t_rsp >= st.t_data, "load answered before the data of an older overlapping store", 0,
                older.addr, $sformatf("at or after cycle %0d", st.t_data), $sformatf("cycle %0d", older.t_rsp));

    // shared halfword: old or new in each load, never newer in the older one
    older_half   = upper ? older.rdata[15:0] : older.rdata[31:16];
    younger_half = upper ? younger.rdata[31:16] : younger.rdata[15:0];
    expect_true(older_half inside {old_half, new_half}, "older load value", 0, shared,
                $sformatf("0x%04h or 0x%04h", old_half, new_half), $sformatf("0x%04h", older_half));
    expect_true(younger_half inside {old_half, new_half}, "younger split load value", 0, shared,
                $sformatf("0x%04h or 0x%04h", old_half, new_half), $sformatf("0x%04h", younger_half));
    crw_log::checks++;
    if (older_half == new_half && younger_half == old_half)
      crw_log::fail("younger split load returned an older write than the older load", 0, younger.tag,
                    younger.name(), younger.addr, $sformatf("0x%04h at 0x%08h", new_half, shared),
                    $sformatf("0x%04h", younger_half));

    // The write is granted after its commit. A younger load free to pass
    // the older one would have read its bank by then.
    if (write.t_commit > younger.t_issue + 2) begin
      in_window[upper]++;
      if (older_half == new_half) newer_seen[upper]++;
    end
  endtask

  virtual task body();
    int n = 0;
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    for (int upper = 1; upper >= 0; upper--) begin
      for (int delay = 0; delay <= LAST_DELAY; delay++) begin
        round(n, upper, delay);
        n++;
      end
    end

    // the sweep must put the write between the two reads at least once
    for (int upper = 0; upper < 2; upper++) begin
      crw_log::note($sformatf("%s word shared: %0d rounds with the write after C2 of the split load, %0d of them newer in the older load",
                              upper ? "upper" : "lower", in_window[upper], newer_seen[upper]));
      expect_true(newer_seen[upper] > 0, "no round put the write between the two loads", 0, BASE,
                  "at least one", "none");
    end
  endtask
endclass
