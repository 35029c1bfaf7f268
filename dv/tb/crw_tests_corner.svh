// ============================================================================
// crw_tests_corner.svh : fence, dead slot, reset, guard and squash tests
// ============================================================================

// ---------------------------------------------------------------- shared checks
class crw_test_corner extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  function void check_value(string what, int hart, crw_op o, bit [31:0] expected, logic [31:0] seen);
    crw_log::checks++;
    if (seen !== expected)
      crw_log::fail(what, hart, o.tag, o.name(), o.addr, $sformatf("0x%08h", expected), $sformatf("0x%08h", seen));
  endfunction

  function void check_op(string what, crw_op o, bit cond, string expected, string seen);
    crw_log::checks++;
    if (!cond) crw_log::fail(what, o.hart, o.tag, o.name(), o.addr, expected, seen);
  endfunction

  // Pushes loads until the next op of the hart gets the given tag. The hart
  // must be quiet, so every pushed op is accepted in turn.
  task automatic pad_to_tag(int hart, bit [5:0] tag, bit [31:0] addr);
    h[hart].wait_quiet();
    for (int n = 6'(tag - h[hart].next_tag); n > 0; n--) h[hart].push(mk(CRW_OP_LW, addr));
  endtask

  // One 64-bit beat read from the DMA port, returning the word of addr
  task automatic dma_read_word(bit [31:0] addr, output logic [31:0] value, output bit ok);
    crw_axi_burst b;
    dma.master.start_read({addr[31:3], 3'b000}, 0, 3, CRW_AXI_INCR);
    b = dma.master.last_burst;
    dma.master.wait_burst(b);
    ok    = !b.aborted && b.data.size() > 0 && b.rresp.size() > 0 && b.rresp[0] == CRW_AXI_OKAY;
    value = ok ? b.data[0][32*addr[2] +: 32] : 'x;
  endtask

  task automatic dma_check_word(string what, bit [31:0] addr, bit [31:0] expected);
    logic [31:0] value;
    bit          ok;
    dma_read_word(addr, value, ok);
    crw_log::checks++;
    if (!ok || value !== expected)
      crw_log::fail(what, CRW_DMA, 0, "axi-read", addr, $sformatf("0x%08h", expected),
                    ok ? $sformatf("0x%08h", value) : "error or aborted read");
  endtask
endclass

// ---------------------------------------------------------------- FENCE with W in its predecessor set
// Checks that FENCE W,W, FENCE W,O and FENCE.TSO are accepted only once the
// hart's store buffer is empty and answer in C2, so a hart 1 load and a DMA
// read started after the FENCE response return the store. Stores drain
// against DMA writes at their bank, or are held by hart 1's LR guard, which
// either runs out or ends with hart 1's SC.
class crw_test_fence_w extends crw_test_corner;
  bit stop;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic bank_noise(int bank);
    while (!stop) begin
      if (dma.pending() < 4) dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
      @(h[0].vif.cb);
    end
  endtask

  virtual task body();
    bit [31:0] base = CRW_TB_SHARED + 32'h400;
    int        bank = 6;
    preload(0, base, 1024);
    wait_quiet();
    h[0].gap_pct = 0;
    fork bank_noise(bank); join_none

    for (int round = 0; round < 18; round++) begin
      int        guard  = round % 3;
      int        kind   = (round / 3) % 3;
      int        count  = 1 + round % 4;
      bit [31:0] word   = base + 32 * round + 4 * bank;
      crw_op     st[$];
      crw_op     fe;
      crw_op     lr;
      crw_op     sc;

      // hart 1 holds a guard on the granule of the first store
      if (guard != 0) begin
        lr = mk(CRW_OP_LR, word ^ ((round / 2) % 2 ? 32'h4 : 32'h0));
        h[1].exec(lr);
      end

      for (int i = 0; i < count; i++) begin
        crw_op s = mk(CRW_OP_SW, word + 32'h100 * i, {16'hfe00 + 16'(round), 16'(i)});
        s.data_delay   = i % 2;
        s.commit_delay = 0;
        st.push_back(s);
        h[0].push(s);
      end
      case (kind)
        0: fe = fence(4'b0001, 4'b0001);
        1: fe = fence(4'b0001, 4'b0100);
        default: fe = mk(CRW_OP_FENCE_TSO, 0);
      endcase
      h[0].push(fe);

      if (guard == 2) begin
        env.cycles(8);
        sc = mk(CRW_OP_SC, lr.addr, 32'h5c5c_0000 + round);
        h[1].exec(sc);
        check_op("SC inside its guard", sc, sc.rdata == 0, "0", $sformatf("%0d", sc.rdata));
      end
      h[0].wait_done(fe);

      // everything started after the FENCE response sees the stores
      begin
        crw_op ld[$];
        foreach (st[i]) begin
          crw_op l = mk(CRW_OP_LW, st[i].addr);
          ld.push_back(l);
          h[1].push(l);
        end
        foreach (st[i]) dma_check_word("DMA read after FENCE W misses an older store", st[i].addr, st[i].sdata);
        foreach (ld[i]) begin
          h[1].wait_done(ld[i]);
          check_value("hart 1 load after FENCE W misses an older store", 1, ld[i], st[i].sdata, ld[i].rdata);
        end
      end

      foreach (st[i])
        check_op("FENCE W accepted before an older store was committed", fe, fe.t_issue > st[i].t_commit,
                 $sformatf("issue after cycle %0d", st[i].t_commit), $sformatf("issue in cycle %0d", fe.t_issue));
      if (guard == 1)
        check_op("FENCE W accepted while the store was held by the guard", fe, fe.t_issue >= lr.t_rsp + 58,
                 $sformatf("issue at or after cycle %0d", lr.t_rsp + 58), $sformatf("issue in cycle %0d", fe.t_issue));
      if (guard == 2)
        check_op("FENCE W accepted before the held store could perform", fe, fe.t_issue > sc.t_rsp - 2,
                 $sformatf("issue after cycle %0d", sc.t_rsp - 2), $sformatf("issue in cycle %0d", fe.t_issue));
      crw_log::note($sformatf("round %0d: guard %0d, %0d stores, FENCE accepted %0d cycles after the last store",
                              round, guard, count, fe.t_issue - st[count - 1].t_issue));
      h[0].wait_quiet();
      h[1].wait_quiet();
    end
    stop = 1;
    env.axi.wait_idle();
  endtask
endclass

// ---------------------------------------------------------------- dead store-buffer slots
// Store S1 (tag 10) fails its BK check and S2 (tag 11) issued one cycle
// later passes it. After S1's fault response the hart squashes from 10 and
// drops everything younger. Checks that a FENCE RW,RW and loads issued next
// are answered, that eight stores fill the buffer in eight cycles and a
// ninth waits for a drain, that every tag answers before the watchdog, and
// that neither S1 nor S2 ever reaches the TCM. S1 is a store, a store over
// a 64-bit boundary, an SC or an AMO, denied by PMP or misaligned. Some
// atomics are committed in C1, before their fault response, and with
// commit_c2 every atomic is committed in C2, the cycle of that response.
class crw_test_dead_slot extends crw_test_corner;
  localparam bit [31:0] READ_ONLY  = CRW_TB_PMP;
  localparam bit [31:0] READ_WRITE = CRW_TB_PMP + 32'h400;

  bit [31:0] known[bit [31:0]];
  bit        commit_c2;

  function new(crw_env env, bit commit_c2);
    super.new(env);
    this.commit_c2    = commit_c2;
    crw_log::watchdog = 100000;
  endfunction

  function bit [31:0] napot(bit [31:0] base, int bytes);
    return (base >> 2) | ((bytes >> 3) - 1);
  endfunction

  task automatic fill_known(bit [31:0] base, int bytes);
    for (int a = 0; a < bytes; a += 4) begin
      known[base + a] = $urandom();
      h[0].push(mk(CRW_OP_SW, base + a, known[base + a]));
    end
  endtask

  function crw_op user(bit [4:0] op, bit [31:0] addr, bit [31:0] data = 0);
    crw_op o = mk(op, addr, data);
    o.priv = CRW_PRIV_U;
    return o;
  endfunction

  // Words of the TCM that a store of op at addr would touch
  function void touched(bit [4:0] op, bit [31:0] addr, ref bit [31:0] words[$]);
    bit [31:0] first = {addr[31:2], 2'b00};
    bit [31:0] last  = addr + crw_size(op) - 1;
    words.push_back(first);
    if ({last[31:2], 2'b00} != first) words.push_back({last[31:2], 2'b00});
  endfunction

  task automatic round(int n, int kind, int rep);
    bit [4:0]  op;
    bit [31:0] s1_addr;
    bit [31:0] s2_addr = READ_WRITE + 32 * n + 4 * (n % 8);
    bit [3:0]  cause   = CRW_CAUSE_ST_ACC;
    int        early   = -1;
    bit [31:0] words[$];
    crw_op     lr;
    crw_op     s1;
    crw_op     s2;
    crw_op     young[$];
    crw_op     fe;
    crw_op     after[$];
    crw_op     fill[$];

    case (kind)
      0: begin op = CRW_OP_SW;      s1_addr = READ_ONLY + 32 * n + 8; end
      1: begin op = CRW_OP_SW;      s1_addr = READ_ONLY + 32 * n + 6; end
      2: begin op = CRW_OP_SC;      s1_addr = READ_ONLY + 32 * n + 4; end
      3: begin op = CRW_OP_AMOADD;  s1_addr = READ_ONLY + 32 * n + 12; end
      4: begin op = CRW_OP_SC;      s1_addr = READ_ONLY + 32 * n + 4;  early = 1; end
      5: begin op = CRW_OP_AMOSWAP; s1_addr = READ_ONLY + 32 * n;      early = 1; end
      6: begin op = CRW_OP_AMOOR;   s1_addr = READ_ONLY + 32 * n + 16; early = 1; end
      7: begin op = CRW_OP_AMOADD;  s1_addr = READ_WRITE + 32'h100 + 8 * n + 2; cause = CRW_CAUSE_ST_MIS; end
      default: begin op = CRW_OP_SC; s1_addr = READ_WRITE + 32'h100 + 8 * n + 1; cause = CRW_CAUSE_ST_MIS; early = 1; end
    endcase
    if (commit_c2 && crw_is_atomic(op)) early = 2;
    touched(op, s1_addr, words);
    words.push_back(s2_addr);

    // S1 gets tag 10, after an LR that sets a reservation for the SC cases
    if (op == CRW_OP_SC) begin
      pad_to_tag(0, 6'd9, READ_WRITE);
      lr = user(CRW_OP_LR, {s1_addr[31:2], 2'b00});
      h[0].push(lr);
      h[0].wait_done(lr);
      h[0].wait_quiet();
      pad_to_tag(0, 6'd10, READ_WRITE);
    end else begin
      pad_to_tag(0, 6'd10, READ_WRITE);
    end
    h[0].wait_quiet();

    h[0].gap_pct             = 0;
    h[0].fault_drops_younger = 1;
    h[0].fault_sq_max        = rep ? 3 : 0;
    s1 = user(op, s1_addr, 32'hdead_0000 + n);
    s1.data_delay   = 0;
    s1.commit_early = early;
    s2 = user(CRW_OP_SW, s2_addr, 32'hbeef_0000 + n);
    s2.data_delay   = rep ? 2 : 0;
    young.push_back(s2);
    young.push_back(user(CRW_OP_LW, words[0]));
    young.push_back(user(CRW_OP_LW, s2_addr));
    h[0].push(s1);
    foreach (young[i]) h[0].push(young[i]);
    h[0].wait_done(s1);
    foreach (young[i]) h[0].wait_done(young[i]);
    h[0].fault_drops_younger = 0;

    check_op("S1 tag", s1, s1.tag == 6'd10, "10", $sformatf("%0d", s1.tag));
    check_op("S2 not issued one cycle after S1", s2, s2.t_issue == s1.t_issue + 1,
             $sformatf("cycle %0d", s1.t_issue + 1), $sformatf("cycle %0d", s2.t_issue));
    check_op("S1 fault", s1, s1.fault && s1.cause == cause, $sformatf("fault cause %0d", cause),
             $sformatf("fault %0d cause %0d", s1.fault, s1.cause));
    check_op("S2 not squashed", s2, s2.killed, "squashed", "retired");

    // the squash restarted numbering at 10
    fe = fence(4'b0011, 4'b0011);
    h[0].push(fe);
    foreach (words[i]) begin
      crw_op l = user(CRW_OP_LW, words[i]);
      after.push_back(l);
      h[0].push(l);
    end
    h[0].wait_done(fe);
    foreach (after[i]) h[0].wait_done(after[i]);
    check_op("FENCE after the squash", fe, fe.tag == 6'd10 && !fe.killed && !fe.fault, "tag 10 answered",
             $sformatf("tag %0d killed %0d fault %0d", fe.tag, fe.killed, fe.fault));
    foreach (after[i]) check_value("load after the squash sees a dead store", 0, after[i], known[words[i]], after[i].rdata);

    // eight stores take the whole buffer, the ninth waits for a drain
    for (int i = 0; i < 9; i++) begin
      bit [31:0] a = READ_WRITE + 32'h300 + 4 * i;
      crw_op     s = user(CRW_OP_SW, a, $urandom());
      s.data_delay   = 0;
      s.commit_delay = 12;
      known[a]       = s.sdata;
      fill.push_back(s);
      h[0].push(s);
    end
    foreach (fill[i]) h[0].wait_done(fill[i]);
    for (int i = 1; i < 8; i++)
      check_op("store buffer short of eight free slots after the squash", fill[i],
               fill[i].t_issue == fill[0].t_issue + i, $sformatf("cycle %0d", fill[0].t_issue + i),
               $sformatf("cycle %0d", fill[i].t_issue));
    check_op("ninth store accepted into a full buffer", fill[8], fill[8].t_issue > fill[0].t_commit,
             $sformatf("after cycle %0d", fill[0].t_commit), $sformatf("cycle %0d", fill[8].t_issue));

    // neither S1 nor S2 is in the TCM, seen by hart 1 and by DMA
    h[0].push(fence(4'b0011, 4'b0011));
    wait_quiet();
    foreach (words[i]) begin
      crw_op l = mk(CRW_OP_LW, words[i]);
      h[1].exec(l);
      check_value("dead store in the TCM", 1, l, known[words[i]], l.rdata);
      dma_check_word("dead store in the TCM", words[i], known[words[i]]);
    end
    crw_log::note($sformatf("round %0d: S1 %s at 0x%08h, commit in C%0d, fault cause %0d", n, s1.name(), s1_addr,
                            early, s1.cause));
  endtask

  virtual task body();
    fill_known(READ_ONLY, 32'h800);
    h[0].push(fence(4'b0011, 4'b0011));
    wait_quiet();
    h[0].csr_write(CRW_CSR_PMPADDR0, napot(READ_ONLY, 1024));
    h[0].csr_write(CRW_CSR_PMPADDR0 + 1, napot(READ_WRITE, 1024));
    h[0].csr_write(CRW_CSR_PMPCFG0, {8'h00, 8'h00, 8'h1b, 8'h19});
    for (int n = 0; n < 18; n++) round(n, n % 9, n / 9);
  endtask
endclass

// ---------------------------------------------------------------- reset inside a write stream
// Both harts drain stores and DMA writes bursts into one region when reset
// asserts at a random point of a cycle. Afterwards every word of the
// region is read by both harts and by DMA. Each word must hold its value from
// before the round or the value of a write in flight at reset (a committed
// store or a DMA beat whose address was accepted), and all three readers
// must see the same value.
class crw_reset_write_obs extends crw_axi_observer;
  crw_axi_burst writes[$];
  crw_axi_burst reads[$];

  virtual function void write_issued(crw_axi_burst b);
    writes.push_back(b);
  endfunction

  virtual function void read_done(crw_axi_burst b);
    reads.push_back(b);
  endfunction
endclass

class crw_test_reset_write extends crw_test_corner;
  localparam bit [31:0] BASE  = 32'h0000_6000;
  localparam int        WORDS = 512;

  crw_reset_write_obs obs;
  bit [31:0]          settled[WORDS];
  bit [31:0]          maybe[int][$];
  bit                 stop;

  function new(crw_env env);
    super.new(env);
    obs = new();
    dma.master.add_observer(obs);
  endfunction

  task automatic dma_stream();
    while (!stop) begin
      if (dma.pending() < 6) begin
        int beats = $urandom_range(1, 16);
        dma.write_words(BASE + 8 * $urandom_range(0, WORDS / 2 - beats), beats);
      end
      env.cycles(1);
    end
  endtask

  function void allow(int index, bit [31:0] value);
    if (index >= 0 && index < WORDS) maybe[index].push_back(value);
  endfunction

  function bit allowed(int index, logic [31:0] value, output string list);
    bit ok = (value === settled[index]);
    list = $sformatf("0x%08h", settled[index]);
    if (maybe.exists(index)) foreach (maybe[index][k]) begin
      list = {list, $sformatf("|0x%08h", maybe[index][k])};
      if (value === maybe[index][k]) ok = 1;
    end
    return ok;
  endfunction

  task automatic one_round(int round);
    crw_op        stores[$];
    crw_op        reads[2][WORDS];
    crw_axi_burst bursts[$];
    int           in_flight = 0;

    obs.writes.delete();
    obs.reads.delete();
    maybe.delete();
    stop = 0;
    fork dma_stream(); join_none
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct = 0;
      for (int i = 0; i < 300; i++) begin
        crw_op o = mk(CRW_OP_SW, BASE + 4 * $urandom_range(0, WORDS - 1), $urandom());
        o.commit_delay = 0;
        stores.push_back(o);
        h[k].push(o);
      end
    end

    // reset at a random cycle of the stream, and a random point in it
    env.cycles($urandom_range(12, 200));
    crw_reset_ctl::hold       = 4 + $urandom_range(0, 3);
    crw_reset_ctl::assert_req = 1;
    while (!env.in_reset) env.cycles(1);
    stop = 1;
    h[0].prog.delete();
    h[1].prog.delete();
    while (env.in_reset) env.cycles(1);
    env.cycles(2);
    wait_quiet();

    // values a write in flight may have left
    foreach (stores[i]) begin
      if (stores[i].committed) begin
        allow((stores[i].addr - BASE) / 4, stores[i].sdata);
        in_flight++;
      end
    end
    foreach (obs.writes[i]) begin
      crw_axi_burst b = obs.writes[i];
      for (int n = 0; n <= b.len; n++) begin
        allow((b.addr + 8 * n - BASE) / 4, b.data[n][31:0]);
        allow((b.addr + 8 * n - BASE) / 4 + 1, b.data[n][63:32]);
      end
    end

    // read the region back through every port
    obs.reads.delete();
    for (int w = 0; w < WORDS; w++) begin
      for (int k = 0; k < 2; k++) begin
        reads[k][w] = mk(CRW_OP_LW, BASE + 4 * w);
        h[k].push(reads[k][w]);
      end
    end
    for (int j = 0; j < WORDS / 32; j++) begin
      dma.master.start_read(BASE + 128 * j, 15, 3, CRW_AXI_INCR);
      bursts.push_back(dma.master.last_burst);
    end
    wait_quiet();
    env.axi.wait_idle();

    for (int w = 0; w < WORDS; w++) begin
      string        list;
      crw_axi_burst b  = bursts[w / 32];
      int           n  = (w % 32) / 2;
      logic [31:0]  dv = (b.data.size() > n) ? b.data[n][32*(w%2) +: 32] : 'x;
      for (int k = 0; k < 2; k++) begin
        crw_log::checks++;
        if (!allowed(w, reads[k][w].rdata, list))
          crw_log::fail("word after reset in mid-write", k, reads[k][w].tag, "lw", BASE + 4 * w, list,
                        $sformatf("0x%08h", reads[k][w].rdata));
      end
      crw_log::checks++;
      if (b.aborted || !allowed(w, dv, list))
        crw_log::fail("word after reset in mid-write", CRW_DMA, b.id, "axi-read", BASE + 4 * w, list,
                      $sformatf("0x%08h", dv));
      crw_log::checks++;
      if (reads[1][w].rdata !== reads[0][w].rdata || dv !== reads[0][w].rdata)
        crw_log::fail("readers disagree after reset", CRW_DMA, b.id, "lw", BASE + 4 * w,
                      $sformatf("0x%08h everywhere", reads[0][w].rdata),
                      $sformatf("hart 1 0x%08h DMA 0x%08h", reads[1][w].rdata, dv));
      settled[w] = reads[0][w].rdata;
    end
    crw_log::note($sformatf("round %0d: %0d committed stores and %0d DMA bursts before reset", round, in_flight,
                            obs.writes.size()));
  endtask

  virtual task body();
    for (int w = 0; w < WORDS; w++) begin
      settled[w] = $urandom();
      h[w % 2].push(mk(CRW_OP_SW, BASE + 4 * w, settled[w]));
    end
    h[0].push(fence(4'b0011, 4'b0011));
    h[1].push(fence(4'b0011, 4'b0011));
    wait_quiet();
    for (int round = 0; round < 6; round++) one_round(round);
  endtask
endclass

// ---------------------------------------------------------------- LR/SC under steady writes to the granule
// Hart 0 increments a counter at 0x4200 with a constrained LR/SC loop while
// other agents write the same granule every cycle: hart 1 to the other word
// (0x4204) or to the upper half of the counter word (0x4202), and DMA the
// same. Every increment must succeed within ATTEMPTS LR/SC pairs: the guard
// rules allow an LR not to arm while writes held by the previous guard still
// wait, one for hart 1 and one for DMA, so at most two pairs fail in a row.
// The low half of the counter must end exactly at the number of increments.
class crw_test_guard_steady extends crw_test_corner;
  localparam int ATTEMPTS   = 4;
  localparam int INCREMENTS = 24;

  bit with_dma;
  bit stop;

  function new(crw_env env, bit with_dma);
    super.new(env);
    this.with_dma = with_dma;
  endfunction

  // who: bit 0 hart 1 other word, bit 1 hart 1 same word, bit 2 DMA other
  // word, bit 3 DMA same word
  task automatic writers(bit [31:0] x, int who);
    int n = 0;
    while (!stop) begin
      if ((who & 3) != 0 && h[1].prog.size() < 2) begin
        crw_op s = (who & 1) ? mk(CRW_OP_SW, x + 4, $urandom()) : mk(CRW_OP_SH, x + 2, 32'h0000_a000 + n);
        s.data_delay = 0;
        h[1].push(s);
      end
      if ((who & 12) != 0 && dma.pending() < 6) begin
        if (who & 4) dma.write_word(x + 4, $urandom());
        else begin
          bit [63:0] data[$];
          bit [7:0]  strb[$];
          data.push_back({32'h0, 16'hd000 + 16'(n), 16'h0});
          strb.push_back(8'h0c);
          dma.master.start_write(x + 2, 0, 1, CRW_AXI_INCR, data, strb);
        end
      end
      n++;
      @(h[1].vif.cb);
    end
  endtask

  task automatic phase(string name, int who);
    bit [31:0] x     = CRW_TB_SHARED + 32'h200;
    int        worst = 0;
    int        total = 0;
    crw_op     fin;
    h[0].push(mk(CRW_OP_SW, x, 0));
    h[0].push(fence(4'b0011, 4'b0011));
    wait_quiet();
    stop = 0;
    fork writers(x, who); join_none
    env.cycles(10);
    for (int i = 0; i < INCREMENTS; i++) begin
      int    tries = 0;
      crw_op lr;
      crw_op sc;
      do begin
        lr = mk(CRW_OP_LR, x);
        h[0].exec(lr);
        sc = mk(CRW_OP_SC, x, lr.rdata + 1);
        sc.data_delay = 0;
        h[0].exec(sc);
        tries++;
      end while (sc.rdata != 0 && tries < 40);
      total += tries;
      if (tries > worst) worst = tries;
      check_op($sformatf("LR/SC increment beyond %0d attempts (%s)", ATTEMPTS, name), sc, tries <= ATTEMPTS && sc.rdata == 0,
               $sformatf("success within %0d", ATTEMPTS), $sformatf("%0d attempts, last SC %0d", tries, sc.rdata));
    end
    stop = 1;
    wait_quiet();
    env.axi.wait_idle();
    fin = mk(CRW_OP_LW, x);
    h[0].exec(fin);
    check_value($sformatf("counter after the increments (%s)", name), 0, fin, INCREMENTS,
                (who & 10) ? {16'h0, fin.rdata[15:0]} : fin.rdata);
    crw_log::note($sformatf("%s: %0d increments in %0d LR/SC pairs, worst %0d", name, INCREMENTS, total, worst));
  endtask

  virtual task body();
    h[1].gap_pct          = 0;
    h[1].commit_delay_max = 0;
    if (!with_dma) begin
      phase("hart 1 on the other word", 1);
      phase("hart 1 on the same word", 2);
    end else begin
      phase("DMA on the other word", 4);
      phase("DMA on the same word", 8);
      phase("hart 1 and DMA", 2 | 4);
    end
  endtask
endclass

// ---------------------------------------------------------------- AMOs in a latency run
// The latency run of the specification (the other hart on the hot bank every
// cycle, DMA saturating it, the own store buffer full) with hart 1 issuing
// AMOs to the hot bank. Each AMO is alone in hart 1's store buffer, so it is
// at the head from its commit. Checks that every AMO answers within
// AMO_BOUND cycles of its commit and that no load takes more than 8 cycles.
class crw_test_amo_window extends crw_test_corner;
  localparam int AMO_BOUND = 16;

  int loads = 20000;
  bit stop;

  function new(crw_env env);
    super.new(env);
    void'($value$plusargs("LOADS=%d", loads));
    crw_log::watchdog = 10 * loads + 100000;
  endfunction

  virtual task body();
    int     bank   = 3;
    int     issued = 0;
    int     worst  = 0;
    int     amo_worst = 0;
    int     amo_count = 0;
    crw_op  q[$];
    h[0].gap_pct          = 0;
    h[1].gap_pct          = 0;
    h[0].same_cycle_pct   = 100;
    h[0].commit_delay_max = 0;
    preload(0, CRW_TB_PRIV0, 32'h1000);
    preload(1, CRW_TB_PRIV1, 32'h1000);
    wait_quiet();
    fork
      begin
        crw_op amo;
        int    gap = 0;
        while (!stop) begin
          if (amo != null && amo.done) begin
            if (!amo.killed && !amo.fault) begin
              int took = amo.t_rsp - amo.t_commit;
              amo_count++;
              if (took > amo_worst) amo_worst = took;
              check_op("AMO answered late at the hot bank", amo, took <= AMO_BOUND,
                       $sformatf("within %0d cycles of its commit", AMO_BOUND), $sformatf("%0d cycles", took));
            end
            amo = null;
            gap = $urandom_range(2, 10);
          end
          if (h[1].prog.size() < 3) begin
            if (amo == null && gap == 0) begin
              amo = mk(CRW_OP_AMOADD, CRW_TB_PRIV1 + 32 * $urandom_range(0, 127) + 4 * bank, 1);
              amo.data_delay = 0;
              h[1].push(amo);
            end else begin
              h[1].push(mk(CRW_OP_LW, CRW_TB_PRIV0 + 32 * $urandom_range(0, 127) + 4 * bank));
              if (gap > 0) gap--;
            end
          end
          @(h[1].vif.cb);
        end
      end
      begin
        while (!stop) begin
          if (dma.pending() < 6) dma.write_word(CRW_TB_DMA + 32 * $urandom_range(0, 127) + 4 * bank, $urandom());
          @(h[0].vif.cb);
        end
      end
      begin
        while (issued < loads) begin
          while (h[0].prog.size() < 4) begin
            crw_op o;
            if ($urandom_range(0, 1)) o = mk(CRW_OP_SW, CRW_TB_PRIV0 + 32'h800 + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
            else begin
              o = mk(CRW_OP_LW, CRW_TB_PRIV0 + 32 * $urandom_range(0, 63) + 4 * bank);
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
              if (lat > worst) worst = lat;
              if (lat > 8)
                check_op("load latency over 8 with AMOs at the bank", o, 0, "8 or less", $sformatf("%0d", lat));
            end
          end
        end
        stop = 1;
      end
    join
    wait_quiet();
    foreach (q[i]) if (!q[i].killed && !q[i].fault && q[i].t_rsp - q[i].t_issue > worst) worst = q[i].t_rsp - q[i].t_issue;
    expect_true(amo_count > 0, "no AMO measured");
    expect_true(worst <= 8, "worst load latency with AMOs at the bank", 0, 0, "8 or less", $sformatf("%0d", worst));
    crw_log::measure("worst_load_latency_amo_window", worst, "8", worst <= 8);
    crw_log::measure("worst_amo_commit_to_response", amo_worst, $sformatf("%0d", AMO_BOUND), amo_worst <= AMO_BOUND);
    crw_log::note($sformatf("%0d AMOs measured", amo_count));
  endtask
endclass

// ---------------------------------------------------------------- request in a squash cycle
// The hart keeps a request presented in the cycle of a squash: a new request
// younger than the squashed op, a request whose own tag is the one squashed,
// and a request already held with ready low. Checks that a request accepted
// in that cycle gets no response and that the op, issued again after the
// squash, gets exactly one. Random traffic with squashes on both harts
// follows.
class crw_test_squash_with_request extends crw_test_corner;
  function new(crw_env env);
    super.new(env);
  endfunction

  function crw_op new_op(int kind, bit [31:0] a);
    case (kind)
      0: return mk(CRW_OP_LW, a);
      1: return mk(CRW_OP_SW, a, $urandom());
      2: return mk(CRW_OP_AMOADD, a, 3);
      3: return mk(CRW_OP_LR, a);
      4: return fence(4'b0010, 4'b0011);
      default: return mk(CRW_OP_SH, a + 7, $urandom());
    endcase
  endfunction

  virtual task body();
    longint accepts_before;
    preload(0, CRW_TB_PRIV0, 2048);
    preload(1, CRW_TB_PRIV1, 2048);
    wait_quiet();

    // a new request in the squash cycle, which is 1 to 3 cycles after the
    // older op's issue, or which names the request's own tag
    h[0].gap_pct        = 0;
    h[0].squash_req_pct = 100;
    for (int same = 0; same < 2; same++) begin
      for (int kind = 0; kind < 6; kind++) begin
        for (int at = 1; at <= 3; at++) begin
          bit [31:0] a   = CRW_TB_PRIV0 + 64 * (kind + 6 * at) + 8 * same;
          crw_op     old = mk(CRW_OP_SW, a + 32, $urandom());
          crw_op     o   = new_op(kind, a);
          accepts_before = h[0].squash_accepts;
          old.squash_at    = same ? 0 : at;
          o.squash_self    = same;
          old.data_delay   = 0;
          old.commit_delay = 4;
          h[0].push(old);
          for (int i = 1; i < at; i++) h[0].push(mk(CRW_OP_LW, a + 4 * i));
          h[0].push(o);
          h[0].push(mk(CRW_OP_LW, a));
          h[0].wait_quiet();
          check_op("request in the squash cycle not accepted", o, h[0].squash_accepts > accepts_before,
                   "accepted and squashed", "refused");
          check_op("op after the squash", o, o.done && !o.killed && !o.fault, "one response", "none");
        end
      end
    end

    // a store held by a full buffer stays presented through the squash
    for (int round = 0; round < 4; round++) begin
      crw_op   s[$];
      longint  held_before = h[0].squash_req_cycles;
      for (int i = 0; i < 9; i++) begin
        crw_op o = mk(CRW_OP_SW, CRW_TB_PRIV0 + 32'h600 + 32 * round + 4 * i, $urandom());
        o.data_delay   = 0;
        o.commit_delay = 30;
        s.push_back(o);
        h[0].push(o);
      end
      s[7 - round].squash_at = 3 + round;
      h[0].wait_quiet();
      expect_true(h[0].squash_req_cycles > held_before, "no request presented in the squash cycle");
      foreach (s[i]) check_op("store after the squash", s[i], s[i].done && !s[i].killed, "one response", "none");
    end
    h[0].gap_pct = 10;

    // random squashes with requests kept in the squash cycle
    for (int k = 0; k < 2; k++) begin
      h[k].squash_permille     = 40;
      h[k].squash_req_pct       = 70;
      h[k].squash_self_permille = 20;
    end
    random_ops(0, CRW_TB_PRIV0, 2048, 1500, 35, 3, 2);
    random_ops(1, CRW_TB_PRIV1, 2048, 1500, 35, 3, 2);
    wait_quiet();
    for (int k = 0; k < 2; k++) begin
      h[k].squash_permille = 0;
      h[k].squash_req_pct  = 0;
      crw_log::note($sformatf("hart %0d: %0d squash cycles with a request, %0d accepted, %0d of them squashing their own tag",
                              k, h[k].squash_req_cycles, h[k].squash_accepts, h[k].squash_self_accepts));
    end
    expect_true(h[0].squash_self_accepts > 0 && h[1].squash_accepts > 0,
                "requests accepted in squash cycles not reached");
  endtask
endclass
