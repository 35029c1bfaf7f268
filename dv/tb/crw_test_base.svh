// ============================================================================
// crw_test_base.svh : test base class and shared sequences
// ============================================================================

class crw_test;
  crw_env        env;
  crw_ref_model  model;
  crw_hart_agent h[2];
  crw_dma_agent  dma;
  bit            skip_readback;
  int            readback_words;
  bit            powerup_random;

  function new(crw_env env);
    this.env   = env;
    this.model = env.model;
    this.h[0]  = env.hart[0];
    this.h[1]  = env.hart[1];
    this.dma   = env.dma;
  endfunction

  virtual task body();
  endtask

  task automatic run();
    body();
    finish();
  endtask

  // ------------------------------------------------------------- op builders
  function crw_op mk(bit [4:0] op, bit [31:0] addr, bit [31:0] data = 0);
    crw_op o = new(op, addr, data);
    return o;
  endfunction

  function crw_op fence(bit [3:0] pred, bit [3:0] succ);
    crw_op o = new(CRW_OP_FENCE, 0);
    o.pred = pred;
    o.succ = succ;
    return o;
  endfunction

  function crw_op nop();
    crw_op o = new(CRW_OP_NOP, 0);
    return o;
  endfunction

  task automatic load(int hart, bit [4:0] op, bit [31:0] addr, output bit [31:0] value);
    crw_op o = mk(op, addr);
    h[hart].exec(o);
    value = o.rdata;
  endtask

  task automatic store(int hart, bit [4:0] op, bit [31:0] addr, bit [31:0] value);
    h[hart].push(mk(op, addr, value));
  endtask

  task automatic wait_quiet();
    env.wait_quiet();
  endtask

  // Fills a region with known values through stores, so later loads have a
  // single allowed value
  task automatic preload(int hart, bit [31:0] base, int bytes);
    for (int a = 0; a < bytes; a += 4) h[hart].push(mk(CRW_OP_SW, base + a, $urandom()));
    h[hart].push(fence(4'b0011, 4'b0011));
  endtask

  function void expect_true(bit cond, string what, int hart = 0, bit [31:0] addr = 0,
                            string expected = "true", string seen = "false");
    crw_log::checks++;
    if (!cond) crw_log::fail(what, hart, 0, "-", addr, expected, seen);
  endfunction

  // ------------------------------------------------------------- closing checks
  // Every written word is read back once all stores have drained, so a lost,
  // duplicated or squashed store shows up as a value the model refuses.
  task automatic finish();
    bit [31:0] words[$];
    int        skipped;
    wait_quiet();
    h[0].push(fence(4'b0011, 4'b0011));
    h[1].push(fence(4'b0011, 4'b0011));
    wait_quiet();
    if (!skip_readback) begin
      model.written_words(words);
      foreach (words[i]) begin
        crw_op o = mk(CRW_OP_LW, words[i]);
        bit    f;
        bit [3:0] c;
        int    hart = i % 2;
        model.expect_fault(hart, o, f, c);
        if (f) begin
          hart = 1 - hart;
          model.expect_fault(hart, o, f, c);
        end
        if (f) skipped++;
        else h[hart].push(o);
      end
      readback_words = words.size() - skipped;
      wait_quiet();
      crw_log::note($sformatf("read back %0d words, %0d denied to both harts", readback_words, skipped));
    end
    for (int k = 0; k < 2; k++) begin
      crw_log::note($sformatf("hart %0d: %0d ops, %0d responses, %0d squashed, %0d faults, %0d squashes, %0d commits",
                              k, h[k].sb.issued, h[k].sb.answered, h[k].sb.squashed, h[k].sb.faults,
                              h[k].squashes, h[k].commits));
    end
    crw_log::note($sformatf("model: %0d loads checked, %0d forwarded, %0d ambiguous, %0d exact SC; DMA %0d writes %0d reads %0d beats checked",
                            model.loads_checked, model.forwarded, model.ambiguous, model.sc_exact,
                            dma.writes_done, dma.reads_done, dma.beats_checked));
    if (model.amo_links > 0)
      crw_log::note($sformatf("model: %0d AMO writes placed directly after the write they read", model.amo_links));
    if (model.cuts_exact + model.cuts_open > 0)
      crw_log::note($sformatf("model: %0d AMOs cut by reset, %0d with every value they may have written, %0d left open",
                              model.cuts_exact + model.cuts_open, model.cuts_exact, model.cuts_open));
    crw_log::note(model.order_summary());
    env.ecc_resolve(1);
    if (model.ecc.queries + model.ecc.finds.size() + model.ecc.faults_seen > 0)
      crw_log::note($sformatf({"ecc: %0d state queries, %0d uncertain, %0d open, %0d words given up, ",
                               "%0d bank-error faults (%0d required), %0d ECC CSR responses, record checks %0d exact ",
                               "%0d loose, ecc_irq %0d cycles high, %0d unchecked"},
                              model.ecc.queries, model.ecc.uncertain, model.ecc.open_sets, model.ecc.words_opened,
                              model.ecc.faults_seen, model.ecc.faults_required, env.ecc_csr_checked,
                              model.ecc.rec_exact, model.ecc.rec_loose, env.irq_high_cycles, env.irq_unchecked));
  endtask

  // ------------------------------------------------------------- random traffic
  // Pushes count random ops for one hart over the given regions
  function void random_ops(int hart, bit [31:0] base, int span, int count, int store_pct = 30,
                           int atomic_pct = 0, int fence_pct = 0, int misaligned_pct = 10,
                           int bank = -1);
    for (int i = 0; i < count; i++) begin
      crw_op     o;
      int        roll = $urandom_range(0, 99);
      bit [31:0] a    = base + $urandom_range(0, span - 8);
      if (bank >= 0) a = {a[31:5], 3'(bank), a[1:0]};
      if (roll < atomic_pct) begin
        bit [4:0] ops[11] = '{CRW_OP_LR, CRW_OP_SC, CRW_OP_AMOSWAP, CRW_OP_AMOADD, CRW_OP_AMOXOR,
                             CRW_OP_AMOAND, CRW_OP_AMOOR, CRW_OP_AMOMIN, CRW_OP_AMOMAX,
                             CRW_OP_AMOMINU, CRW_OP_AMOMAXU};
        o = mk(ops[$urandom_range(0, 10)], {a[31:2], 2'b00}, $urandom());
        o.aq = $urandom_range(0, 3) == 0;
        o.rl = $urandom_range(0, 3) == 0;
      end else if (roll < atomic_pct + fence_pct) begin
        o = fence(4'($urandom_range(1, 3)), 4'($urandom_range(1, 3)));
        if ($urandom_range(0, 5) == 0) o.op = CRW_OP_FENCE_TSO;
      end else begin
        bit [4:0] lops[5] = '{CRW_OP_LB, CRW_OP_LH, CRW_OP_LW, CRW_OP_LBU, CRW_OP_LHU};
        bit [4:0] sops[3] = '{CRW_OP_SB, CRW_OP_SH, CRW_OP_SW};
        bit       st      = roll < atomic_pct + fence_pct + store_pct;
        o = st ? mk(sops[$urandom_range(0, 2)], a, $urandom()) : mk(lops[$urandom_range(0, 4)], a);
        if ($urandom_range(0, 99) >= misaligned_pct) begin
          int size = 1 << o.op[1:0];
          o.addr = o.addr & ~(size - 1);
        end
      end
      o.fresh_data = 1;
      h[hart].push(o);
    end
  endfunction
endclass
