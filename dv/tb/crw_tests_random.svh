// ============================================================================
// crw_tests_random.svh : random traffic, reset and measurement tests
// ============================================================================

// ---------------------------------------------------------------- unique write values
// Every store, SC and AMOSWAP queued by these tests carries bytes that no
// other write to the same addresses carries, so the model can name the
// write behind each byte a read returns.
class crw_test_unique extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  function void make_unique(int hart, int first);
    for (int i = first; i < h[hart].prog.size(); i++) begin
      crw_op o = h[hart].prog[i];
      if (crw_is_store(o.op)) o.sdata = model.fresh_value(o.addr, crw_size(o.op));
      else if (o.op == CRW_OP_SC || o.op == CRW_OP_AMOSWAP) o.sdata = model.fresh_value(o.addr, 4);
    end
  endfunction

  task automatic unique_preload(int hart, bit [31:0] base, int bytes);
    int first = h[hart].prog.size();
    preload(hart, base, bytes);
    make_unique(hart, first);
  endtask

  function void unique_ops(int hart, bit [31:0] base, int span, int count, int store_pct,
                           int atomic_pct, int fence_pct, int misaligned_pct);
    int first = h[hart].prog.size();
    random_ops(hart, base, span, count, store_pct, atomic_pct, fence_pct, misaligned_pct);
    make_unique(hart, first);
  endfunction
endclass

// ---------------------------------------------------------------- random traffic
class crw_test_random extends crw_test_unique;
  bit shared;
  int ops_per_hart = 3000;
  bit stop;

  function new(crw_env env, bit shared);
    super.new(env);
    this.shared = shared;
  endfunction

  task automatic dma_traffic(bit [31:0] base, int span);
    while (!stop) begin
      if (dma.pending() < 6) dma.random_burst(base, span, 1);
      env.cycles($urandom_range(0, 6));
    end
  endtask

  virtual task body();
    bit [31:0] base[3];
    int        span = shared ? 1024 : 4096;
    base[0] = shared ? CRW_TB_SHARED : CRW_TB_PRIV0;
    base[1] = shared ? CRW_TB_SHARED : CRW_TB_PRIV1;
    base[2] = shared ? CRW_TB_SHARED : CRW_TB_DMA;
    unique_preload(0, base[0], span);
    if (!shared) unique_preload(1, base[1], span);
    if (!shared) unique_preload(0, base[2], span);
    wait_quiet();
    env.axi.rready_pct = 70;
    env.axi.bready_pct = 70;
    env.axi.aw_gap_pct = 20;
    env.axi.w_gap_pct  = 20;
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct         = 10;
      h[k].squash_permille = 15;
      h[k].max_data_delay  = 6;
    end
    fork
      dma_traffic(base[2], span);
    join_none
    fork
      unique_ops(0, base[0], span, ops_per_hart, 35, 3, 2, 10);
      unique_ops(1, base[1], span, ops_per_hart, 35, 3, 2, 10);
    join
    while (!(h[0].quiet() && h[1].quiet())) env.cycles(1);
    stop = 1;
    env.axi.wait_idle();
    env.axi.rready_pct = 100;
    env.axi.bready_pct = 100;
  endtask
endclass

// ---------------------------------------------------------------- reset in mid-traffic
class crw_test_reset extends crw_test_unique;
  bit stop;
  bit first_cycle;

  function new(crw_env env, bit first_cycle);
    super.new(env);
    this.first_cycle = first_cycle;
  endfunction

  virtual task body();
    unique_preload(0, CRW_TB_PRIV0, 1024);
    unique_preload(1, CRW_TB_PRIV1, 1024);
    unique_preload(0, CRW_TB_SHARED, 512);
    unique_preload(1, CRW_TB_DMA, 1024);
    wait_quiet();
    for (int round = 0; round < 3; round++) begin
      unique_ops(0, round == 1 ? CRW_TB_SHARED : CRW_TB_PRIV0, round == 1 ? 512 : 1024, 400, 50, 2, 2, 10);
      unique_ops(1, round == 1 ? CRW_TB_SHARED : CRW_TB_PRIV1, round == 1 ? 512 : 1024, 400, 50, 2, 2, 10);
      for (int i = 0; i < 12; i++) dma.random_burst(CRW_TB_DMA, 1024, 0);
      env.cycles($urandom_range(60, 200));

      // reset asserted at an odd point inside a cycle
      crw_reset_ctl::hold   = 4 + $urandom_range(0, 3);
      crw_reset_ctl::assert_req = 1;
      while (!env.in_reset) env.cycles(1);
      h[0].prog.delete();
      h[1].prog.delete();
      if (!first_cycle) begin
        while (env.in_reset) env.cycles(1);
        env.cycles(3);
      end
      // one access queued on every port for the first cycle after reset
      h[0].push(mk(CRW_OP_LW, CRW_TB_PRIV0 + 4 * round));
      h[1].push(mk(CRW_OP_SW, CRW_TB_PRIV1 + 4 * round, model.fresh_value(CRW_TB_PRIV1 + 4 * round, 4)));
      fork
        h[0].csr_check(CRW_CSR_PMPCFG0);
      join_none
      while (env.in_reset) env.cycles(1);
      dma.write_word(CRW_TB_DMA + 8 * round, model.fresh_value(CRW_TB_DMA + 8 * round, 4));
      dma.master.start_read(CRW_TB_DMA + 64, 1, 3, CRW_AXI_INCR);
      wait_quiet();
      for (int k = 0; k < 2 && first_cycle; k++) begin
        crw_log::checks++;
        if (h[k].first_accept_wait < 0 || h[k].first_accept_wait > 3)
          crw_log::fail("first request after reset", k, 0, "-", 0, "accepted by the third cycle",
                        $sformatf("cycle %0d", h[k].first_accept_wait));
      end
      h[1].csr_check(CRW_CSR_PMPADDR0);
    end
  endtask
endclass

// ---------------------------------------------------------------- random initial state
// Needs the simulator's random two-state start. Words never written may hold
// any value, but never an unknown one.
class crw_test_rand_init extends crw_test_unique;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int i = 0; i < 128; i++) begin
      h[0].push(mk(CRW_OP_LW, CRW_TB_SHARED + 32'h800 + 4 * i));
      h[1].push(mk(CRW_OP_LHU, CRW_TB_SHARED + 32'h900 + 4 * i + 1));
    end
    dma.master.start_read(CRW_TB_SHARED + 32'ha00, 15, 3, CRW_AXI_INCR);
    wait_quiet();
    unique_preload(0, CRW_TB_PRIV0, 512);
    unique_preload(1, CRW_TB_PRIV1, 512);
    wait_quiet();
    unique_ops(0, CRW_TB_PRIV0, 512, 500, 40, 2, 2, 10);
    unique_ops(1, CRW_TB_PRIV1, 512, 500, 40, 2, 2, 10);
    wait_quiet();
  endtask
endclass

// ---------------------------------------------------------------- worst-case load latency
class crw_test_latency extends crw_test;
  int loads  = 100000;
  bit amos;
  bit stop;

  function new(crw_env env, bit amos);
    super.new(env);
    this.amos = amos;
    void'($value$plusargs("LOADS=%d", loads));
    crw_log::watchdog = 10 * loads + 100000;
  endfunction

  virtual task body();
    int     bank = 3;
    int     issued = 0;
    int     worst  = 0;
    int     hist[int];
    longint start = crw_log::now;
    crw_op  q[$];
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    h[0].same_cycle_pct = 100;
    h[0].commit_delay_max = 0;
    preload(0, CRW_TB_PRIV0, 32'h1000);
    preload(1, CRW_TB_PRIV1, 32'h1000);
    wait_quiet();
    fork
      // other hart: the hot bank every cycle, and AMOs there when asked
      begin
        int n = 0;
        while (!stop) begin
          if (h[1].prog.size() < 3) begin
            if (amos && n % 6 == 0) h[1].push(mk(CRW_OP_AMOADD, CRW_TB_PRIV1 + 32 * $urandom_range(0, 127) + 4 * bank, 1));
            else h[1].push(mk(CRW_OP_LW, CRW_TB_PRIV0 + 32 * $urandom_range(0, 127) + 4 * bank));
            n++;
          end
          @(h[1].vif.cb);
        end
      end
      // DMA: back-to-back narrow writes into the hot bank
      begin
        while (!stop) begin
          if (dma.pending() < 6) dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 127) + 4 * bank, $urandom());
          @(h[0].vif.cb);
        end
      end
      // own hart: stores keep the buffer full, loads to other rows
      begin
        while (issued < loads) begin
          while (h[0].prog.size() < 4) begin
            crw_op o;
            if ($urandom_range(0, 1)) o = mk(CRW_OP_SW, CRW_TB_PRIV0 + 32'h800 + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
            else begin
              o = mk(CRW_OP_LW, CRW_TB_PRIV0 + 32 * $urandom_range(0, 63) + 4 * bank);
              if ($urandom_range(0, 9) == 0) o.addr += 2;
              q.push_back(o);
              issued++;
            end
            o.data_delay = 0;
            h[0].push(o);
          end
          @(h[0].vif.cb);
          while (q.size() > 0 && q[0].done) begin
            crw_op o = q.pop_front();
            if (!o.killed && !o.fault) begin
              int lat = o.t_rsp - o.t_issue;
              hist[lat]++;
              if (lat > worst) worst = lat;
            end
          end
        end
        stop = 1;
      end
    join
    wait_quiet();
    while (q.size() > 0) begin
      crw_op o = q.pop_front();
      int lat = o.t_rsp - o.t_issue;
      hist[lat]++;
      if (lat > worst) worst = lat;
    end
    foreach (hist[l]) crw_log::note($sformatf("load latency %0d: %0d loads", l, hist[l]));
    crw_log::note($sformatf("%0d loads in %0d cycles, stores held at the port in %0d cycles", issued,
                            crw_log::now - start, h[0].store_stalls));
    crw_log::measure(amos ? "worst_load_latency_amo" : "worst_load_latency", worst, "8", worst <= 8);
    crw_log::checks++;
    if (worst > 8) crw_log::fail("worst-case load latency", 0, 0, "-", 0, "8 cycles or fewer", $sformatf("%0d cycles", worst));
  endtask
endclass

// ---------------------------------------------------------------- throughput
class crw_test_throughput extends crw_test;
  int ops = 6000;
  bit stop;

  function new(crw_env env);
    super.new(env);
    void'($value$plusargs("OPS=%d", ops));
  endfunction

  task automatic one_mix(string name, int store_pct);
    longint acc0[2];
    longint start;
    longint cycles;
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].same_cycle_pct   = 100;
      h[k].commit_delay_max = 0;
      random_ops(k, k ? CRW_TB_PRIV1 : CRW_TB_PRIV0, 4096, ops, store_pct, 0, 0, 0);
    end
    // skip the first cycles, where the queues fill
    env.cycles(20);
    start = crw_log::now;
    for (int k = 0; k < 2; k++) acc0[k] = h[k].accepted;
    env.cycles(ops * 3 / 4);
    cycles = crw_log::now - start;
    for (int k = 0; k < 2; k++) begin
      real rate = real'(h[k].accepted - acc0[k]) / real'(cycles);
      crw_log::measure($sformatf("accesses_per_cycle_%s_hart%0d", name, k), rate, "0.85", rate >= 0.85);
      crw_log::checks++;
      if (rate < 0.85)
        crw_log::fail($sformatf("accesses per cycle, %s", name), k, 0, "-", 0, "0.85 or more",
                      $sformatf("%0.3f", rate));
    end
    h[0].wait_quiet();
    h[1].wait_quiet();
  endtask

  virtual task body();
    preload(0, CRW_TB_PRIV0, 4096);
    preload(1, CRW_TB_PRIV1, 4096);
    preload(0, CRW_TB_DMA, 4096);
    wait_quiet();
    fork
      begin
        while (!stop) begin
          bit [63:0] data[$];
          bit [7:0]  strb[$];
          data.push_back({$urandom(), $urandom()});
          strb.push_back(8'hff);
          dma.master.start_write(CRW_TB_DMA + 8 * $urandom_range(0, 511), 0, 3, CRW_AXI_INCR, data, strb);
          env.cycles(4);
        end
      end
    join_none
    one_mix("loads", 0);
    one_mix("stores30", 30);
    one_mix("stores100", 100);
    stop = 1;
    env.axi.wait_idle();
  endtask
endclass
