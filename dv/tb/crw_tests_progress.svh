// ============================================================================
// crw_tests_progress.svh : LR/SC progress under streamed writes
// ============================================================================

// ---------------------------------------------------------------- LR/SC loop against write streams
// One hart runs a constrained LR/SC loop on a granule, round after round,
// while another agent writes the granule in every cycle it can: the DMA port
// with narrow and full beats while the other hart loads from the same banks,
// the other hart with stores that write both words of the granule, the other
// hart with SCs that fail, or the other hart with both. Failing SCs alone
// write nothing, so only the last kind shows a guard missing after one.
//
// Each loop must succeed by its second attempt (interface specification,
// sections 5.4 and 5.6). An LR that performs while no write to the granule
// counts as waiting arms a guard, and its SC, granted well inside the 64
// cycles of the guard, ends that guard with the reservation intact, so the
// loop succeeds. A write counts as waiting only while a guard holds it or as
// the next write of the same agent after a held one. With E the grant of the
// SC that ended the last guard, a held DMA beat is granted by E + 5 and a held
// store by E + 7, and that agent's next write, offered one cycle later, is
// granted by its 5th or 7th cycle of offer, so nothing counts as waiting after
// E + 14. A held SC is granted sooner. The next LR is presented after the SC
// response in E + 2, committed a cycle after its acceptance and granted from
// the cycle after its commit, so it performs in E + 5 or later. Its SC is
// granted in E + 10 or later by the same steps and answers in E + 12, and the
// LR of a second attempt therefore performs in E + 15 or later, where it must
// arm a guard. At most one failed loop can come before each success.
class crw_test_lrsc_write_stream extends crw_test_corner;
  localparam int ATTEMPTS    = 2;
  localparam int GIVE_UP     = 40;
  localparam int ROUNDS      = 12;
  localparam int LOAD_OFFSET = 32'h400;

  localparam int FROM_DMA    = 0;
  localparam int FROM_STORES = 1;
  localparam int FROM_SCS    = 2;
  localparam int FROM_MIXED  = 3;

  bit    stop;
  int    writers_running;
  int    loops[4];
  int    retried[4];
  int    worst[4];
  string source_name[4] = '{"DMA stream", "two-word stores", "failing SCs", "failing SCs and stores"};

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 200000;
  endfunction

  function crw_op atomic_op(bit [4:0] op, bit [31:0] addr);
    crw_op o = mk(op, addr, (op == CRW_OP_LR) ? 32'h0 : model.fresh_value(addr, 4));
    o.data_delay   = 0;
    o.commit_early = 1;
    return o;
  endfunction

  // ------------------------------------------------------------- DMA writes
  // kind 0: four bytes of one word, 1: four halfwords over both words,
  // 2: both words as two 32-bit beats, 3: one 32-bit beat, 4: one full beat
  task automatic dma_burst(bit [31:0] granule);
    int        kind = $urandom_range(0, 4);
    bit [31:0] word = granule + 4 * $urandom_range(0, 1);
    bit [31:0] addr;
    int        len;
    int        size;
    bit [1:0]  burst;
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    case (kind)
      0:       begin addr = word + $urandom_range(0, 3);        len = 3; size = 0; burst = CRW_AXI_WRAP; end
      1:       begin addr = granule + 2 * $urandom_range(0, 3); len = 3; size = 1; burst = CRW_AXI_WRAP; end
      2:       begin addr = word;                               len = 1; size = 2; burst = CRW_AXI_WRAP; end
      3:       begin addr = word;                               len = 0; size = 2; burst = CRW_AXI_INCR; end
      default: begin addr = granule;                            len = 0; size = 3; burst = CRW_AXI_INCR; end
    endcase
    for (int n = 0; n <= len; n++) begin
      data.push_back(dma.fresh_beat(addr, len, size, burst, n));
      strb.push_back(8'hff);
    end
    dma.master.start_write(addr, len, size, burst, data, strb);
  endtask

  // The queue is kept deep enough for W to be valid in every cycle.
  task automatic dma_stream(bit [31:0] granule);
    writers_running++;
    while (!stop) begin
      while (dma.pending() < 6) dma_burst(granule);
      @(h[0].vif.cb);
    end
    writers_running--;
  endtask

  // Loads of another row in the granule's banks keep the DMA beats waiting.
  task automatic load_stream(int hart, bit [31:0] granule);
    writers_running++;
    while (!stop) begin
      while (h[hart].prog.size() < 2)
        h[hart].push(mk(CRW_OP_LW, granule + LOAD_OFFSET + 4 * $urandom_range(0, 1)));
      @(h[hart].vif.cb);
    end
    writers_running--;
  endtask

  // ------------------------------------------------------------- hart writes
  function void push_store(int hart, bit [4:0] op, bit [31:0] addr);
    crw_op o = mk(op, addr, model.fresh_value(addr, crw_size(op)));
    o.data_delay = 0;
    h[hart].push(o);
  endfunction

  // A misaligned SW or SH within the granule is one write of both words, and
  // an SW pair merges into one when the first is still unwritten at the
  // commit of the second.
  function void push_wide_store(int hart, bit [31:0] granule);
    case ($urandom_range(0, 2))
      0: push_store(hart, CRW_OP_SW, granule + $urandom_range(1, 3));
      1: push_store(hart, CRW_OP_SH, granule + 3);
      default: begin
        push_store(hart, CRW_OP_SW, granule);
        push_store(hart, CRW_OP_SW, granule + 4);
      end
    endcase
  endfunction

  // The hart takes no reservation in this test, so every SC fails.
  function void push_failing_sc(int hart, bit [31:0] granule);
    h[hart].push(atomic_op(CRW_OP_SC, granule + 4 * $urandom_range(0, 1)));
  endfunction

  task automatic hart_stream(int hart, bit [31:0] granule, int source);
    writers_running++;
    while (!stop) begin
      while (h[hart].prog.size() < 2) begin
        if (source == FROM_STORES || (source == FROM_MIXED && $urandom_range(0, 1))) push_wide_store(hart, granule);
        else push_failing_sc(hart, granule);
      end
      @(h[hart].vif.cb);
    end
    writers_running--;
  endtask

  // ------------------------------------------------------------- one loop
  task automatic lrsc_loop(int hart, bit [31:0] addr, int source, int round);
    int     attempts = 0;
    longint bound_missed = -1;
    crw_op  sc;
    do begin
      crw_op lr = atomic_op(CRW_OP_LR, addr);
      h[hart].exec(lr);
      repeat ($urandom_range(1, 4)) h[hart].push(nop());
      sc = atomic_op(CRW_OP_SC, addr);
      h[hart].exec(sc);
      attempts++;
      if (sc.rdata != 0 && attempts == ATTEMPTS) bound_missed = sc.t_rsp;
    end while (sc.rdata != 0 && attempts < GIVE_UP);

    loops[source]++;
    if (attempts > 1) retried[source]++;
    if (attempts > worst[source]) worst[source] = attempts;
    check_op($sformatf("LR/SC loop against %s not done within %0d attempts", source_name[source], ATTEMPTS),
             sc, attempts <= ATTEMPTS && sc.rdata == 0,
             $sformatf("SC success by attempt %0d", ATTEMPTS),
             $sformatf("round %0d: SC of attempt %0d failed in cycle %0d, %0d attempts, last SC %0d",
                       round, ATTEMPTS, bound_missed, attempts, sc.rdata));
  endtask

  // ------------------------------------------------------------- one phase
  task automatic phase(int source, int hart);
    bit [31:0] granule = CRW_TB_SHARED + 32'h100 + 8 * $urandom_range(0, 63);
    bit [31:0] addr    = granule + 4 * $urandom_range(0, 1);
    int        other   = 1 - hart;
    int        start   = retried[source];

    stop = 0;
    case (source)
      FROM_DMA: fork
        dma_stream(granule);
        load_stream(other, granule);
      join_none
      default: fork
        hart_stream(other, granule, source);
      join_none
    endcase
    env.cycles($urandom_range(8, 16));

    for (int round = 0; round < ROUNDS; round++) lrsc_loop(hart, addr, source, round);

    stop = 1;
    while (writers_running > 0) @(h[0].vif.cb);
    wait_quiet();
    crw_log::note($sformatf("%s, loop on hart %0d at 0x%08h: %0d loops, %0d needed a second attempt",
                            source_name[source], hart, addr, ROUNDS, retried[source] - start));
  endtask

  virtual task body();
    preload(0, CRW_TB_SHARED + 32'h100, 32'h700);
    wait_quiet();
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end

    for (int source = FROM_DMA; source <= FROM_MIXED; source++) begin
      int first = $urandom_range(0, 1);
      phase(source, first);
      phase(source, 1 - first);
    end
    for (int source = FROM_DMA; source <= FROM_MIXED; source++)
      crw_log::note($sformatf("%s: %0d loops, %0d needed a second attempt, worst %0d",
                              source_name[source], loops[source], retried[source], worst[source]));
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_progress(string name, crw_env env);
  case (name)
    "lrsc_write_stream": begin crw_test_lrsc_write_stream t = new(env); return t; end
    default: return null;
  endcase
endfunction
