// ============================================================================
// crw_tests_directed.svh : directed top-level tests
// ============================================================================

localparam bit [31:0] CRW_TB_PRIV0  = 32'h0000_1000;
localparam bit [31:0] CRW_TB_PRIV1  = 32'h0000_2000;
localparam bit [31:0] CRW_TB_DMA    = 32'h0000_3000;
localparam bit [31:0] CRW_TB_SHARED = 32'h0000_4000;
localparam bit [31:0] CRW_TB_PMP    = 32'h0000_5000;

// ---------------------------------------------------------------- widths and banks
class crw_test_widths_banks extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic one_hart(int hart);
    bit [31:0] base = hart ? CRW_TB_PRIV1 : CRW_TB_PRIV0;
    bit [4:0]  lops[5] = '{CRW_OP_LB, CRW_OP_LH, CRW_OP_LW, CRW_OP_LBU, CRW_OP_LHU};
    bit [4:0]  sops[3] = '{CRW_OP_SB, CRW_OP_SH, CRW_OP_SW};
    preload(hart, base, 64);
    for (int bank = 0; bank < 8; bank++) begin
      foreach (sops[s]) begin
        int ssize = 1 << s;
        for (int off = 0; off < 4; off += ssize) begin
          bit [31:0] a = base + 32 * (s % 2) + 4 * bank;
          h[hart].push(mk(sops[s], a + off, $urandom()));
          foreach (lops[l]) begin
            int lsize = 1 << lops[l][1:0];
            for (int lo = 0; lo < 4; lo += lsize) h[hart].push(mk(lops[l], a + lo));
          end
        end
      end
    end
    h[hart].wait_quiet();
  endtask

  virtual task body();
    fork
      one_hart(0);
      one_hart(1);
    join
  endtask
endclass

// ---------------------------------------------------------------- misaligned
class crw_test_misaligned extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic one_hart(int hart);
    bit [31:0] base = (hart ? CRW_TB_PRIV1 : CRW_TB_PRIV0) + 32'h200;
    preload(hart, base, 128);
    for (int k = 0; k < 24; k++) begin
      for (int off = 1; off < 4; off++) begin
        bit [31:0] a = base + 4 * k + off;
        h[hart].push(mk(CRW_OP_SW, a, $urandom()));
        h[hart].push(mk(CRW_OP_LW, a));
        h[hart].push(mk(CRW_OP_LHU, a + 1));
        h[hart].push(mk(CRW_OP_SH, a + 2, $urandom()));
        h[hart].push(mk(CRW_OP_LH, a + 2));
        h[hart].push(mk(CRW_OP_LW, a - 1));
        h[hart].push(mk(CRW_OP_LB, a + 3));
      end
    end
    h[hart].wait_quiet();

    // the top of the window: the upper word of each access lies outside
    for (int w = 0; w < 4; w++) h[hart].push(mk(CRW_OP_SW, 32'h0001_fff0 + 4 * w, $urandom()));
    h[hart].push(mk(CRW_OP_LW, 32'h0001_fffe));
    h[hart].push(mk(CRW_OP_LH, 32'h0001_ffff));
    h[hart].push(mk(CRW_OP_SW, 32'h0001_fffd, $urandom()));
    h[hart].push(mk(CRW_OP_LW, 32'h0001_fff6));
    h[hart].push(mk(CRW_OP_LW, 32'h0002_0000));
    h[hart].push(mk(CRW_OP_SB, 32'hffff_fff0, 1));
    h[hart].wait_quiet();
  endtask

  virtual task body();
    fork
      one_hart(0);
      one_hart(1);
    join
  endtask
endclass

// ---------------------------------------------------------------- load-to-use
class crw_test_load_to_use extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic timed(crw_op o, ref int worst);
    h[0].exec(o);
    if (o.t_rsp - o.t_issue > worst) worst = o.t_rsp - o.t_issue;
  endtask

  virtual task body();
    int aligned    = 0;
    int misaligned = 0;
    int misdword   = 0;
    int forwarded  = 0;
    crw_op st;
    preload(0, CRW_TB_PRIV0, 256);
    wait_quiet();
    for (int bank = 0; bank < 8; bank++) begin
      env.cycles(4);
      timed(mk(CRW_OP_LW, CRW_TB_PRIV0 + 4 * bank), aligned);
      env.cycles(4);
      timed(mk(CRW_OP_LW, CRW_TB_PRIV0 + 32 + 4 * bank + 2), misaligned);
      env.cycles(4);
      timed(mk(CRW_OP_LHU, CRW_TB_PRIV0 + 64 + 4 * bank + 3), misaligned);
      env.cycles(4);
      timed(mk(CRW_OP_LW, CRW_TB_PRIV0 + 96 + 8 * (bank % 4) + 5), misdword);
      env.cycles(4);
      st = mk(CRW_OP_SW, CRW_TB_PRIV0 + 128 + 4 * bank, $urandom());
      st.data_delay   = 0;
      st.commit_delay = 6;
      h[0].push(st);
      timed(mk(CRW_OP_LW, CRW_TB_PRIV0 + 128 + 4 * bank), forwarded);
      h[0].wait_quiet();
    end
    crw_log::measure("load_to_use_aligned", aligned, "2", aligned <= 2);
    crw_log::measure("load_to_use_misaligned", misaligned, "2", misaligned <= 2);
    crw_log::measure("load_to_use_misaligned_64bit", misdword, "2", misdword <= 2);
    crw_log::measure("load_to_use_forwarded", forwarded, "2", forwarded <= 2);
  endtask
endclass

// ---------------------------------------------------------------- forwarding of two stores
class crw_test_fwd_two_stores extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    preload(0, CRW_TB_PRIV0, 256);
    wait_quiet();
    for (int k = 0; k < 32; k++) begin
      bit [31:0] a = CRW_TB_PRIV0 + 8 * k;
      crw_op     s1;
      crw_op     s2;
      int        form = k % 4;
      case (form)
        0: begin s1 = mk(CRW_OP_SB, a + 1, $urandom()); s2 = mk(CRW_OP_SH, a + 2, $urandom()); end
        1: begin s1 = mk(CRW_OP_SH, a, $urandom());     s2 = mk(CRW_OP_SB, a + 2, $urandom()); end
        2: begin s1 = mk(CRW_OP_SW, a, $urandom());     s2 = mk(CRW_OP_SB, a + 1, $urandom()); end
        3: begin s1 = mk(CRW_OP_SB, a + 3, $urandom()); s2 = mk(CRW_OP_SH, a + 4, $urandom()); end
      endcase
      s1.commit_delay = 8;
      s2.commit_delay = 8;
      s1.data_delay   = (k / 4) % 3;
      s2.data_delay   = (k / 8) % 4;
      h[0].push(s1);
      h[0].push(s2);
      h[0].push(mk(CRW_OP_LH, a + 1 + (form == 3 ? 2 : 0)));
      h[0].push(mk(CRW_OP_LHU, a + 2));
      h[0].push(mk(CRW_OP_LW, a + 1));
      h[0].push(mk(CRW_OP_LW, a));
      h[0].wait_quiet();
    end
  endtask
endclass

// ---------------------------------------------------------------- DR-1: same-word load against the drain
class crw_test_dr1_drain extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    int rounds = 0;
    int ahead  = 0;
    preload(0, CRW_TB_PRIV0, 2048);
    wait_quiet();
    h[0].gap_pct = 0;
    for (int gap = 0; gap < 10; gap++) begin
      for (int variant = 0; variant < 4; variant++) begin
        bit [31:0] a = CRW_TB_PRIV0 + 32 * (gap * 4 + variant) + 4 * ((gap + variant) % 8);
        crw_op     s = mk(variant == 3 ? CRW_OP_SB : CRW_OP_SW, a, $urandom());
        crw_op     reads[$];
        s.data_delay   = 0;
        s.commit_delay = 0;
        h[0].push(s);
        for (int i = 0; i < gap; i++) h[0].push(nop());
        reads.push_back(mk(variant == 1 ? CRW_OP_LH : CRW_OP_LW, a));
        if (variant == 2) reads.push_back(mk(CRW_OP_LW, a));
        foreach (reads[i]) h[0].push(reads[i]);
        h[0].wait_quiet();

        // The write is first offered in the cycle after the commit, and a load
        // of the hart to the same bank is offered ahead of it. A load accepted
        // in that cycle and answered in C2 has read the bank in C0, and the
        // write is then granted in the load's C1.
        foreach (reads[i]) begin
          if (reads[i].t_issue == s.t_commit + 1 && reads[i].t_rsp == reads[i].t_issue + 2) begin
            ahead++;
            break;
          end
        end
        rounds++;
        env.cycles(3);
      end
    end
    crw_log::note($sformatf("load read its bank one cycle before the drain in %0d of %0d rounds", ahead, rounds));
    expect_true(ahead > 0, "no load read its bank one cycle before the drain", 0, CRW_TB_PRIV0,
                "at least 1 round", "0 rounds");
  endtask
endclass

// ---------------------------------------------------------------- DR-3: commit in the head's grant cycle
class crw_test_dr3_merge extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    int    n     = 0;
    int    meets = 0;
    crw_op reads[$];
    preload(0, CRW_TB_PRIV0, 2048);
    wait_quiet();
    h[0].gap_pct = 0;
    for (int gap = 0; gap < 4; gap++) begin
      for (int delay = 0; delay < 4; delay++) begin
        for (int off = 1; off < 8; off += 3) begin
          bit [31:0] p = CRW_TB_PRIV0 + 8 * n;
          crw_op     a = mk(CRW_OP_SB, p, $urandom());
          crw_op     b = mk(CRW_OP_SB, p + off, $urandom());
          longint    reads_done = 0;
          a.commit_delay = 0;
          a.data_delay   = 0;
          b.commit_delay = delay;
          b.data_delay   = 0;
          h[0].push(a);
          for (int i = 0; i < gap; i++) h[0].push(nop());
          h[0].push(b);
          h[0].wait_quiet();

          // The head is written in the cycle after its commit when no load of
          // the hart needs its bank in that cycle, and a load answered by the
          // cycle after that was granted before it. A store committed one
          // cycle after the head then commits in the head's grant cycle.
          foreach (reads[i]) if (reads[i].t_rsp > reads_done) reads_done = reads[i].t_rsp;
          if (b.t_commit == a.t_commit + 1 && reads_done <= a.t_commit + 2) meets++;
          env.cycles(6);
          reads.delete();
          reads.push_back(mk(CRW_OP_LW, p));
          reads.push_back(mk(CRW_OP_LW, p + 4));
          foreach (reads[i]) h[0].push(reads[i]);
          n++;
        end
      end
    end
    crw_log::note($sformatf("second store committed in the head's grant cycle in %0d of %0d rounds", meets, n));
    expect_true(meets > 0, "no second store committed in the head's grant cycle", 0, CRW_TB_PRIV0,
                "at least 1 round", "0 rounds");
    // byte streams with the other hart on the same banks
    for (int i = 0; i < 400; i++) begin
      crw_op s = mk(CRW_OP_SB, CRW_TB_PRIV0 + 1024 + $urandom_range(0, 63), $urandom());
      s.commit_delay = $urandom_range(0, 2);
      h[0].push(s);
      if (i % 3 == 0) h[1].push(mk(CRW_OP_LW, CRW_TB_PRIV0 + 1024 + 4 * $urandom_range(0, 15)));
    end
    wait_quiet();
  endtask
endclass

// ---------------------------------------------------------------- DR-4: mailbox polling in one bank
class crw_test_dr4_mailbox extends crw_test;
  bit with_dma;
  bit stop_dma;

  function new(crw_env env, bit with_dma);
    super.new(env);
    this.with_dma = with_dma;
  endfunction

  // Polls with up to four loads in flight until one returns value
  task automatic poll(int hart, bit [4:0] op, bit [31:0] addr, bit [31:0] value);
    crw_op q[$];
    int    loads = 0;
    forever begin
      while (q.size() < 4) begin
        crw_op o = mk(op, addr);
        h[hart].push(o);
        q.push_back(o);
        loads++;
      end
      @(h[hart].vif.cb);
      while (q.size() > 0 && q[0].done) begin
        crw_op o = q.pop_front();
        if (!o.killed && !o.fault && o.rdata == value) begin
          h[hart].wait_quiet();
          return;
        end
      end
      if (loads > 20000) begin
        crw_log::fail("mailbox value never seen", hart, 0, crw_op_name(op), addr,
                      $sformatf("0x%08h", value), "old value after 20000 polls");
        h[hart].prog.delete();
        h[hart].wait_quiet();
        return;
      end
    end
  endtask

  task automatic dma_noise(bit [31:0] bank_base);
    while (!stop_dma) begin
      if (dma.pending() < 4) dma.write_word(bank_base + 32 * $urandom_range(8, 63), $urandom());
      @(h[0].vif.cb);
    end
  endtask

  virtual task body();
    bit [31:0] flag = CRW_TB_SHARED + 8;
    bit [31:0] ack  = CRW_TB_SHARED + 32 + 8;
    h[0].push(mk(CRW_OP_SW, flag, 0));
    h[0].push(mk(CRW_OP_SW, ack, 0));
    h[0].push(fence(4'b0011, 4'b0011));
    wait_quiet();
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    if (with_dma) fork dma_noise(CRW_TB_SHARED + 8); join_none
    for (int round = 1; round <= 16; round++) begin
      int sender = round % 2;
      int other  = 1 - sender;
      fork
        begin
          h[sender].push(mk(CRW_OP_SW, flag, round));
          poll(sender, CRW_OP_LBU, ack, round & 8'hff);
        end
        begin
          poll(other, CRW_OP_LW, flag, round);
          h[other].push(mk(CRW_OP_SB, ack, round));
        end
      join
    end
    stop_dma = 1;
    wait_quiet();
  endtask
endclass

// ---------------------------------------------------------------- squash in each stage
class crw_test_squash extends crw_test;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [4:0] targets[6] = '{CRW_OP_LW, CRW_OP_LH, CRW_OP_SW, CRW_OP_SB, CRW_OP_AMOADD, CRW_OP_LR};
    preload(0, CRW_TB_PRIV0, 1024);
    preload(1, CRW_TB_PRIV1, 1024);
    wait_quiet();
    h[0].gap_pct = 0;
    for (int stage = 1; stage <= 6; stage++) begin
      foreach (targets[t]) begin
        bit [31:0] a = CRW_TB_PRIV0 + 64 * t + 4 * stage;
        crw_op     old = mk(CRW_OP_SW, a + 512, $urandom());
        crw_op     o   = mk(targets[t], (t == 1 || t == 2) ? a + 3 : a, $urandom());
        old.commit_delay = 0;
        old.data_delay   = 0;
        o.squash_at      = stage;
        o.data_delay     = stage % 3;
        h[0].push(old);
        h[0].push(o);
        h[0].push(mk(CRW_OP_LW, a));
        h[0].push(mk(CRW_OP_SW, a + 4, $urandom()));
        h[0].push(mk(CRW_OP_LW, a + 4));
        h[0].wait_quiet();
      end
    end

    // the squash lands in the cycle the older store is committed
    for (int i = 0; i < 16; i++) begin
      bit [31:0] a = CRW_TB_PRIV0 + 8 * i;
      crw_op     s = mk(CRW_OP_SW, a, $urandom());
      crw_op     y = mk(i % 2 ? CRW_OP_SW : CRW_OP_SB, a + 4, $urandom());
      s.commit_delay = 0;
      s.data_delay   = 0;
      y.data_delay   = 0;
      y.squash_at    = 2;
      h[0].push(s);
      h[0].push(y);
      h[0].push(mk(CRW_OP_LW, a));
      h[0].wait_quiet();
    end
    expect_true(h[0].commit_squash_cycles > 0, "no squash fell in a commit cycle");
    foreach (h[0].squash_stage[k]) crw_log::note($sformatf("squashes %0d cycles after issue: %0d", k, h[0].squash_stage[k]));

    // random squashes on both harts
    h[0].squash_permille = 40;
    h[1].squash_permille = 40;
    random_ops(0, CRW_TB_PRIV0, 1024, 1500, 35, 2, 2);
    random_ops(1, CRW_TB_PRIV1, 1024, 1500, 35, 2, 2);
    wait_quiet();
    h[0].squash_permille = 0;
    h[1].squash_permille = 0;
    expect_true(h[0].squash_stage.exists(1) && h[0].squash_stage.exists(2) && h[0].squash_stage.exists(3),
                "squash stages C1, C2 and C3 not all reached");
  endtask
endclass
