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
// With at_drives, rst_ni falls 1 ns after an edge, in the instant in which
// the harts drive their requests and CSR requests, and both CSR channels
// carry random PMP and ECC register traffic through every reset. A ready
// output that moves in that instant follows the new request, and the
// resets in which one did are counted.
class crw_test_reset extends crw_test_unique;
  bit      stop;
  bit      first_cycle;
  bit      at_drives;
  bit      csr_stop;
  int      csr_running;
  int      rounds = 3;
  int      moved;
  int      aimed;
  int      csr_done[2];
  realtime ready_change[2];

  localparam int WINDOW = 400;

  function new(crw_env env, bit first_cycle, bit at_drives = 0);
    super.new(env);
    this.first_cycle = first_cycle;
    this.at_drives   = at_drives;
    if (at_drives) rounds = 8;
  endfunction

  // ------------------------------------------------------------ fall watch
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
      realtime fall;
      @(negedge h[0].vif.rst_ni);
      fall = $realtime;
      #0.1;
      for (int k = 0; k < 2; k++) begin
        if (ready_change[k] == fall) begin
          moved++;
          crw_log::note($sformatf("hart %0d req_ready moved to %b with the fall of rst_ni, valid %b op %s", k,
                                  h[k].vif.req_ready, h[k].vif.req_valid, crw_op_name(h[k].vif.req_op)));
        end
      end
    end
  endtask

  // ------------------------------------------------------------ reset instant
  // Store-buffer slots that stay taken at least through the next cycle:
  // those of every uncommitted store, LR, SC and AMO, and of the request
  // accepted now.
  function int held_slots(int k);
    int held;
    foreach (h[k].inflight[i]) if (!h[k].inflight[i].committed) held += slots(h[k].inflight[i]);
    return held + slots(h[k].pending);
  endfunction

  function int slots(crw_op o);
    if (crw_is_atomic(o.op)) return 1;
    if (!crw_is_store(o.op)) return 0;
    return (o.addr[2:0] + crw_size(o.op) > 8) ? 2 : 1;
  endfunction

  function bit surely_refused(crw_op o, int held);
    if (crw_is_store(o.op) || crw_is_atomic(o.op)) return held + slots(o) > 8;
    if (crw_is_fence(o.op)) return held > 0 && (o.pred[CRW_FENCE_W_BIT] || o.op == CRW_OP_FENCE_TSO);
    return 0;
  endfunction

  // A load can be taken in the next cycle unless the load queue is full or
  // the issue slot is taken. An atomic in flight may take the slot once
  // committed, and a load taken now may take it from the next cycle when it
  // loses arbitration, which the ports do not show in time.
  function bit load_room(int k);
    int open;
    foreach (h[k].inflight[i]) begin
      if (crw_is_atomic(h[k].inflight[i].op) && !h[k].inflight[i].answered) return 0;
      if (crw_is_load(h[k].inflight[i].op) && !h[k].inflight[i].answered) open++;
    end
    return open + crw_is_load(h[k].pending.op) < 8;
  endfunction

  // Hart k's request is taken at the coming edge, and the next op is
  // presented 1 ns after it. Ready is expected to move then when one of the
  // two is a load with room and the state of the next cycle surely refuses
  // the other, because only a refusal can be told for sure from the ports.
  function bit ready_will_move(int k);
    crw_op now_op = h[k].pending;
    crw_op next_op;
    int    held;
    if (now_op == null || h[k].vif.req_valid !== 1'b1 || h[k].vif.req_ready !== 1'b1) return 0;
    if (h[k].drv_sq_idx >= 0 || h[k].drv_sq_self || h[k].prog.size() == 0) return 0;
    next_op = h[k].prog[0];
    if (next_op.op == CRW_OP_NOP) return 0;
    held = held_slots(k);
    if (crw_is_load(now_op.op)) return load_room(k) && surely_refused(next_op, held);
    return crw_is_load(next_op.op) && load_room(k) && surely_refused(now_op, held - slots(now_op));
  endfunction

  // ------------------------------------------------------------ CSR traffic
  // PMP address writes change no permission while every entry is off. Hart
  // 0 ends with a read, which reset holds back to the first cycles after it.
  task automatic csr_traffic(int k);
    csr_running++;
    while (!csr_stop) begin
      bit [31:0] value;
      bit        error;
      env.cycles($urandom_range(0, 3));
      case ($urandom_range(0, 3))
        0:       h[k].csr_check(CRW_CSR_PMPCFG0 + 12'($urandom_range(0, 3)));
        1:       h[k].csr_check(CRW_CSR_PMPADDR0 + 12'($urandom_range(0, 15)));
        2:       h[k].csr_write(CRW_CSR_PMPADDR0 + 12'($urandom_range(0, 15)), $urandom());
        default: h[k].csr_access(0, CRW_CSR_ECCCTL + 12'($urandom_range(0, 15)), 0, value, error);
      endcase
      csr_done[k]++;
    end
    if (k == 0) h[k].csr_check(CRW_CSR_PMPCFG0);
    csr_running--;
  endtask

  virtual task body();
    unique_preload(0, CRW_TB_PRIV0, 1024);
    unique_preload(1, CRW_TB_PRIV1, 1024);
    unique_preload(0, CRW_TB_SHARED, 512);
    unique_preload(1, CRW_TB_DMA, 1024);
    wait_quiet();
    if (at_drives) begin
      crw_reset_ctl::with_inputs = 1;
      fork
        watch_ready(0);
        watch_ready(1);
        watch_fall();
      join_none
    end
    for (int round = 0; round < rounds; round++) begin
      bit shared = round % 3 == 1;
      unique_ops(0, shared ? CRW_TB_SHARED : CRW_TB_PRIV0, shared ? 512 : 1024, 400, 50, 2, 2, 10);
      unique_ops(1, shared ? CRW_TB_SHARED : CRW_TB_PRIV1, shared ? 512 : 1024, 400, 50, 2, 2, 10);
      for (int i = 0; i < 12; i++) dma.random_burst(CRW_TB_DMA, 1024, 0);
      if (at_drives) begin
        csr_stop = 0;
        fork
          csr_traffic(0);
          csr_traffic(1);
        join_none
      end
      env.cycles($urandom_range(60, 200));

      // reset asserted at an odd point inside a cycle, or in the instant of
      // the hart drives, there at an edge after which a hart's ready is
      // expected to follow its next request
      crw_reset_ctl::hold = 4 + $urandom_range(0, 3);
      if (at_drives) begin
        bit found;
        h[0].gap_pct = 0;
        h[1].gap_pct = 0;
        for (int i = 0; i < WINDOW && !found; i++) begin
          @(h[0].vif.cb);
          #2.5;
          found = ready_will_move(0) || ready_will_move(1);
        end
        if (found) aimed++;
      end
      crw_reset_ctl::assert_req = 1;
      if (at_drives) begin
        @(h[0].vif.cb);
        #1.5;
        h[0].gap_pct = 10;
        h[1].gap_pct = 10;
      end
      while (!env.in_reset) env.cycles(1);
      if (at_drives) begin
        env.cycles(2);
        csr_stop = 1;
      end
      h[0].prog.delete();
      h[1].prog.delete();
      if (!first_cycle) begin
        while (env.in_reset) env.cycles(1);
        env.cycles(3);
      end
      // one access queued on every port for the first cycle after reset
      h[0].push(mk(CRW_OP_LW, CRW_TB_PRIV0 + 4 * round));
      h[1].push(mk(CRW_OP_SW, CRW_TB_PRIV1 + 4 * round, model.fresh_value(CRW_TB_PRIV1 + 4 * round, 4)));
      if (!at_drives) begin
        fork
          h[0].csr_check(CRW_CSR_PMPCFG0);
        join_none
      end
      while (env.in_reset) env.cycles(1);
      dma.write_word(CRW_TB_DMA + 8 * round, model.fresh_value(CRW_TB_DMA + 8 * round, 4));
      dma.master.start_read(CRW_TB_DMA + 64, 1, 3, CRW_AXI_INCR);
      wait_quiet();
      while (csr_running > 0) env.cycles(1);
      for (int k = 0; k < 2 && first_cycle; k++) begin
        crw_log::checks++;
        if (h[k].first_accept_wait < 0 || h[k].first_accept_wait > 3)
          crw_log::fail("first request after reset", k, 0, "-", 0, "accepted by the third cycle",
                        $sformatf("cycle %0d", h[k].first_accept_wait));
      end
      h[1].csr_check(CRW_CSR_PMPADDR0);
    end
    if (at_drives) begin
      crw_reset_ctl::with_inputs = 0;
      crw_log::note($sformatf("resets aimed at a ready move %0d, ready outputs moved in the instant of the fall %0d, of %0d resets",
                              aimed, moved, rounds));
      crw_log::note($sformatf("CSR accesses: hart 0 %0d, hart 1 %0d", csr_done[0], csr_done[1]));
      expect_true(moved > 0, "no ready output moved in the instant of a fall of rst_ni", 0, 0, "at least one reset",
                  "none");
      for (int k = 0; k < 2; k++) expect_true(csr_done[k] > 0, "no CSR traffic", k);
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
