// ============================================================================
// crw_tests_smepmp.svh : 32-entry PMP and Smepmp tests
// ============================================================================

// ---------------------------------------------------------------- shared steps
class crw_test_smepmp extends crw_test;
  localparam bit [2:0]  MML   = 3'b001;
  localparam bit [2:0]  MMWP  = 3'b010;
  localparam bit [2:0]  RLB   = 3'b100;
  localparam bit [1:0]  OFF   = 2'd0;
  localparam bit [1:0]  TOR   = 2'd1;
  localparam bit [1:0]  NA4   = 2'd2;
  localparam bit [1:0]  NAPOT = 2'd3;
  localparam int        LAST  = crw_pmp_model::ENTRIES - 1;

  bit [4:0] data_ops[12] = '{CRW_OP_LW, CRW_OP_LH, CRW_OP_LBU, CRW_OP_LHU, CRW_OP_SW, CRW_OP_SH,
                             CRW_OP_SB, CRW_OP_LR, CRW_OP_SC, CRW_OP_AMOADD, CRW_OP_AMOSWAP,
                             CRW_OP_AMOOR};
  int       faults_expected[2];
  int       allowed_expected[2];

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] napot(bit [31:0] base, int bytes);
    return (base >> 2) | ((bytes >> 3) - 1);
  endfunction

  function bit [7:0] cfg_byte(bit [1:0] a, bit [3:0] lrwx);
    return {lrwx[3], 2'b00, a, lrwx[0], lrwx[1], lrwx[2]};
  endfunction

  task automatic set_cfg(int hart, int entry, bit [7:0] value);
    bit [31:0] word = model.pmp[hart].csr_read(CRW_CSR_PMPCFG0 + entry / 4);
    word[8 * (entry % 4) +: 8] = value;
    h[hart].csr_write(CRW_CSR_PMPCFG0 + entry / 4, word);
  endtask

  task automatic set_addr(int hart, int entry, bit [31:0] value);
    h[hart].csr_write(CRW_CSR_PMPADDR0 + entry, value);
  endtask

  task automatic set_sec(int hart, bit [2:0] bits);
    h[hart].csr_write(CRW_CSR_MSECCFG, {29'($urandom), bits});
  endtask

  // every PMP register read back and compared with the model
  task automatic read_all(int hart);
    for (int n = 0; n <= LAST / 4; n++) h[hart].csr_check(CRW_CSR_PMPCFG0 + n);
    for (int n = 0; n <= LAST; n++) h[hart].csr_check(CRW_CSR_PMPADDR0 + n);
    h[hart].csr_check(CRW_CSR_MSECCFG);
    h[hart].csr_check(CRW_CSR_MSECCFGH);
  endtask

  task automatic expect_sec(int hart, bit [2:0] bits, string what);
    expect_true(model.pmp[hart].mseccfg() == {29'd0, bits}, what, hart, {20'd0, CRW_CSR_MSECCFG},
                $sformatf("0x%0h", bits), $sformatf("0x%0h in the model", model.pmp[hart].mseccfg()));
    h[hart].csr_check(CRW_CSR_MSECCFG);
  endtask

  function crw_op probe(int hart, bit priv, bit [4:0] op, bit [31:0] addr);
    crw_op o = mk(op, addr, $urandom());
    o.priv = priv;
    h[hart].push(o);
    return o;
  endfunction

  // The scoreboard checks every outcome against the model. The step checks
  // that the model expects what the stimulus was built for, so a setup that
  // misses its region shows up.
  task automatic probe_expect(int hart, bit priv, bit [4:0] op, bit [31:0] addr, bit deny, string what);
    crw_op o = probe(hart, priv, op, addr);
    h[hart].wait_done(o);
    expect_true(o.exp_fault == deny, what, hart, addr, deny ? "model fault" : "model no fault",
                o.exp_fault ? "model fault" : "model no fault");
  endtask

  function void random_probe(int hart, bit [31:0] base, int span);
    bit [4:0]  op = data_ops[$urandom_range(0, 11)];
    bit [31:0] a  = base + $urandom_range(0, span - 1);
    if ($urandom_range(0, 5) != 0) a &= ~((crw_size(op) == 4) ? 32'd3 : (crw_size(op) == 2) ? 32'd1 : 32'd0);
    void'(probe(hart, $urandom_range(0, 1), op, a));
  endfunction

  // outcome totals of the ops the model has judged
  function void tally(int hart, crw_op ops[$]);
    foreach (ops[i]) if (ops[i].exp_fault) faults_expected[hart]++; else allowed_expected[hart]++;
  endfunction

  // Reset in the middle of whatever runs, then wait for its end
  task automatic pulse_reset(int hold = 4);
    crw_reset_ctl::hold       = hold;
    crw_reset_ctl::assert_req = 1;
    while (!env.in_reset) env.cycles(1);
    h[0].prog.delete();
    h[1].prog.delete();
    while (env.in_reset) env.cycles(1);
  endtask

  task automatic quiet_both();
    for (int k = 0; k < 2; k++) h[k].push(fence(4'b0011, 4'b0011));
    wait_quiet();
  endtask
endclass

// ---------------------------------------------------------------- every L R W X row under each mode bit
// Entries 0 to 15 hold the 16 rows as NAPOT regions of 256 bytes from
// ROWS, entries 16 to 31 hold them again in reverse order from ROWS_HIGH,
// with NA4 words in between, and GAP matches no entry. The two harts run
// different mode bits at the same time, and every pair is run on each hart.
class crw_test_smepmp_modes extends crw_test_smepmp;
  localparam bit [31:0] ROWS      = 32'h0000_5000;
  localparam bit [31:0] GAP       = 32'h0000_6000;
  localparam bit [31:0] ROWS_HIGH = 32'h0000_7000;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic setup_rows(int hart, bit [2:0] modes);
    // RLB first, so that the locked executable rows can be made under MML
    set_sec(hart, RLB | (modes & MMWP));
    for (int row = 0; row < 16; row++) set_addr(hart, row, napot(ROWS + 32'h100 * row, 256));
    for (int k = 0; k < 16; k++)
      set_addr(hart, 16 + k, k[0] ? (ROWS_HIGH + 32'h100 * k + 32'h40) >> 2 : napot(ROWS_HIGH + 32'h100 * k, 128));
    if (modes[0]) set_sec(hart, RLB | modes);
    for (int row = 0; row < 16; row++) set_cfg(hart, row, cfg_byte(NAPOT, row));
    for (int k = 0; k < 16; k++) set_cfg(hart, 16 + k, cfg_byte(k[0] ? NA4 : NAPOT, 15 - k));
    set_sec(hart, modes);
    expect_sec(hart, modes, "RLB cleared");
    set_sec(hart, modes | RLB);
    expect_sec(hart, modes, "RLB set with locked entries");
    read_all(hart);
  endtask

  virtual task body();
    crw_op ops[2][$];
    preload(0, ROWS, 32'h1000);
    preload(1, ROWS_HIGH, 32'h1000);
    preload(0, GAP, 32'h100);
    wait_quiet();
    for (int phase = 0; phase < 4; phase++) begin
      bit [2:0] modes[2];
      modes[0] = 3'(phase);
      modes[1] = 3'(3 - phase);
      crw_log::note($sformatf("phase %0d: hart 0 mseccfg 0x%0h, hart 1 mseccfg 0x%0h", phase, modes[0], modes[1]));
      if (phase > 0) pulse_reset();
      fork
        setup_rows(0, modes[0]);
        setup_rows(1, modes[1]);
      join

      // every row in both modes with each kind of access, then random ops
      for (int k = 0; k < 2; k++) begin
        for (int row = 0; row < 16; row++) begin
          foreach (data_ops[n]) begin
            ops[k].push_back(probe(k, CRW_PRIV_M, data_ops[n], ROWS + 32'h100 * row + 32'h10 + 4 * n));
            ops[k].push_back(probe(k, CRW_PRIV_U, data_ops[n], ROWS_HIGH + 32'h100 * (15 - row) + 32'h10 + 4 * n));
            ops[k].push_back(probe(k, CRW_PRIV_U, data_ops[n], ROWS + 32'h100 * row + 32'h80 + 4 * n));
            ops[k].push_back(probe(k, CRW_PRIV_M, data_ops[n], ROWS_HIGH + 32'h100 * (15 - row) + 32'h40));
          end
        end
        foreach (data_ops[n]) begin
          ops[k].push_back(probe(k, CRW_PRIV_M, data_ops[n], GAP + 4 * n));
          ops[k].push_back(probe(k, CRW_PRIV_U, data_ops[n], GAP + 4 * n));
        end
      end
      for (int i = 0; i < 400; i++) begin
        int k = i % 2;
        case ($urandom_range(0, 2))
          0: random_probe(k, ROWS, 32'h1000);
          1: random_probe(k, ROWS_HIGH, 32'h1000);
          default: random_probe(k, GAP - 32'h20, 32'h140);
        endcase
      end
      quiet_both();
      for (int k = 0; k < 2; k++) begin
        tally(k, ops[k]);
        ops[k].delete();
      end
    end
    crw_log::note($sformatf("model outcomes of the row probes: hart 0 %0d faults %0d allowed, hart 1 %0d faults %0d allowed",
                            faults_expected[0], allowed_expected[0], faults_expected[1], allowed_expected[1]));
    for (int k = 0; k < 2; k++)
      expect_true(faults_expected[k] > 0 && allowed_expected[k] > 0, "row probes both fault and pass", k);
  endtask
endclass

// ---------------------------------------------------------------- entry 31 denies the upper word alone
// A misaligned word over EDGE crosses a bank and a region boundary. Entry 30
// is a shared data region below EDGE and entry 31 an inaccessible region
// from EDGE, as TOR on one hart and as NAPOT on the other, then swapped.
// MML is set, and MMWP in the second half. Entries 0 to 28 hold regions
// elsewhere.
class crw_test_smepmp_split extends crw_test_smepmp;
  localparam bit [31:0] EDGE  = 32'h0000_9000;
  localparam bit [31:0] OTHER = 32'h0000_a000;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic setup_edge(int hart, bit use_napot, bit [3:0] upper_row);
    for (int e = 0; e < LAST - 2; e++) begin
      set_addr(hart, e, napot(OTHER + 32'h40 * e, 64));
      set_cfg(hart, e, cfg_byte(NAPOT, 4'($urandom_range(0, 7))));
    end
    if (use_napot) begin
      set_cfg(hart, LAST - 2, 0);
      set_addr(hart, LAST - 1, napot(EDGE - 32'h100, 256));
      set_addr(hart, LAST, napot(EDGE, 256));
      set_cfg(hart, LAST - 1, cfg_byte(NAPOT, 4'b0011));
      set_cfg(hart, LAST, cfg_byte(NAPOT, upper_row));
    end else begin
      set_addr(hart, LAST - 2, (EDGE - 32'h100) >> 2);
      set_addr(hart, LAST - 1, EDGE >> 2);
      set_addr(hart, LAST, (EDGE + 32'h100) >> 2);
      set_cfg(hart, LAST - 2, 0);
      set_cfg(hart, LAST - 1, cfg_byte(TOR, 4'b0011));
      set_cfg(hart, LAST, cfg_byte(TOR, upper_row));
    end
    read_all(hart);
  endtask

  task automatic split_probes(int hart);
    for (int priv = 0; priv < 2; priv++) begin
      string mode = priv ? "M" : "U";
      // the lower word alone is allowed, the upper word alone denied
      probe_expect(hart, priv, CRW_OP_LW, EDGE - 4, 0, {mode, " load of the word below the edge"});
      probe_expect(hart, priv, CRW_OP_LW, EDGE, 1, {mode, " load of the word above the edge"});
      for (int off = 1; off < 4; off++) begin
        probe_expect(hart, priv, CRW_OP_LW, EDGE - off, 1, {mode, " split load over the edge"});
        probe_expect(hart, priv, CRW_OP_SW, EDGE - off, 1, {mode, " split store over the edge"});
      end
      probe_expect(hart, priv, CRW_OP_LH, EDGE - 1, 1, {mode, " split halfword load"});
      probe_expect(hart, priv, CRW_OP_LHU, EDGE - 1, 1, {mode, " split halfword load"});
      probe_expect(hart, priv, CRW_OP_SH, EDGE - 1, 1, {mode, " split halfword store"});
      probe_expect(hart, priv, CRW_OP_LW, EDGE - 6, 0, {mode, " split load below the edge"});
      probe_expect(hart, priv, CRW_OP_SW, EDGE - 7, 0, {mode, " split store below the edge"});
    end
  endtask

  virtual task body();
    preload(0, EDGE - 32'h100, 32'h200);
    wait_quiet();
    for (int half = 0; half < 2; half++) begin
      if (half > 0) pulse_reset();
      for (int k = 0; k < 2; k++) set_sec(k, half ? (MML | MMWP) : MML);
      for (int swap = 0; swap < 2; swap++) begin
        fork
          setup_edge(0, swap, 4'b0000);
          setup_edge(1, !swap, 4'b0000);
        join
        fork
          split_probes(0);
          split_probes(1);
        join
        for (int i = 0; i < 200; i++) random_probe(i % 2, EDGE - 32'h40, 32'h80);
        quiet_both();
      end
      // an M-mode-only rule of entry 31 that allows reads: M split loads pass
      for (int k = 0; k < 2; k++) begin
        set_cfg(k, LAST, cfg_byte(TOR, 4'b1100));
        probe_expect(k, CRW_PRIV_M, CRW_OP_LW, EDGE - 2, 0, "M split load with entry 31 M-mode read only");
        probe_expect(k, CRW_PRIV_M, CRW_OP_SW, EDGE - 2, 1, "M split store with entry 31 M-mode read only");
        probe_expect(k, CRW_PRIV_U, CRW_OP_LW, EDGE - 2, 1, "U split load with entry 31 M-mode only");
      end
      quiet_both();
    end
  endtask
endclass

// ---------------------------------------------------------------- TOR at entry 0
// Entry 0 as TOR covers every word below pmpaddr0. Every row is tried there
// with MML clear on hart 0 and set on hart 1, RLB kept set so that the
// locked rows can be rewritten, then pmpaddr0 = 0 which matches nothing.
class crw_test_smepmp_tor0 extends crw_test_smepmp;
  localparam bit [31:0] TOP = 32'h0000_0400;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic rows(int hart);
    crw_op ops[$];
    set_sec(hart, hart ? (RLB | MML) : RLB);
    set_addr(hart, 0, TOP >> 2);
    set_addr(hart, 1, napot(TOP, 256));
    set_cfg(hart, 1, cfg_byte(NAPOT, 4'b0011));
    for (int row = 0; row < 16; row++) begin
      set_cfg(hart, 0, cfg_byte(TOR, row));
      h[hart].csr_check(CRW_CSR_PMPCFG0);
      foreach (data_ops[n]) begin
        ops.push_back(probe(hart, n % 2, data_ops[n], 4 * n));
        ops.push_back(probe(hart, (n + 1) % 2, data_ops[n], TOP - 4 - 4 * n));
      end
      for (int off = 1; off < 4; off++) begin
        ops.push_back(probe(hart, CRW_PRIV_M, CRW_OP_LW, TOP - off));
        ops.push_back(probe(hart, CRW_PRIV_U, CRW_OP_SW, TOP - off));
      end
      for (int i = 0; i < 20; i++) random_probe(hart, 0, TOP + 32'h40);
      h[hart].push(fence(4'b0011, 4'b0011));
      h[hart].wait_quiet();
    end
    tally(hart, ops);
    set_addr(hart, 0, 0);
    for (int i = 0; i < 40; i++) random_probe(hart, 0, 32'h80);
    h[hart].wait_quiet();
    set_sec(hart, hart ? MML : 3'b000);
    read_all(hart);
  endtask

  virtual task body();
    preload(0, 0, TOP + 32'h100);
    wait_quiet();
    fork
      rows(0);
      rows(1);
    join
    for (int k = 0; k < 2; k++)
      expect_true(faults_expected[k] > 0 && allowed_expected[k] > 0, "entry 0 probes both fault and pass", k);
  endtask
endclass

// ---------------------------------------------------------------- both harts, different random configurations
// Each round gives each hart its own random 32 entries and mode bits and
// runs both harts at once over one shared span. Reset separates rounds, so
// the sticky bits differ between them.
class crw_test_smepmp_two_harts extends crw_test_smepmp;
  localparam bit [31:0] BASE = 32'h0000_c000;
  localparam int        SPAN = 32'h2000;
  int rounds = 6;

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] random_addr(int entry);
    int pick = $urandom_range(0, 2);
    if (pick == 0) return (BASE + SPAN / 32 * entry + 4 * $urandom_range(0, 15)) >> 2;
    if (pick == 1) begin
      int bytes = 8 << $urandom_range(0, 7);
      return napot((BASE + $urandom_range(0, SPAN - 1)) & ~(bytes - 1), bytes);
    end
    return (BASE + 4 * $urandom_range(0, SPAN / 4 - 1)) >> 2;
  endfunction

  task automatic random_setup(int hart);
    bit [2:0] modes = {1'($urandom_range(0, 1)), 1'($urandom_range(0, 3) == 0), 1'($urandom_range(0, 1))};
    if (modes[2]) set_sec(hart, RLB);
    if (modes[0]) set_sec(hart, modes);
    for (int e = 0; e <= LAST; e++) set_addr(hart, e, random_addr(e));
    for (int n = 0; n <= LAST / 4; n++) begin
      bit [31:0] word = $urandom();
      for (int b = 0; b < 4; b++) word[8 * b + 7] = $urandom_range(0, 3) == 0;
      h[hart].csr_write(CRW_CSR_PMPCFG0 + n, word);
    end
    if (modes[1]) set_sec(hart, modes);
    if ($urandom_range(0, 1)) set_sec(hart, modes & ~RLB);
    // writes that locks may drop or MML may refuse
    for (int i = 0; i < 6; i++) begin
      if ($urandom_range(0, 1)) set_addr(hart, $urandom_range(0, LAST), random_addr($urandom_range(0, LAST)));
      else h[hart].csr_write(CRW_CSR_PMPCFG0 + $urandom_range(0, LAST / 4), $urandom());
    end
    read_all(hart);
  endtask

  virtual task body();
    void'($value$plusargs("ROUNDS=%d", rounds));
    preload(0, BASE, SPAN / 2);
    preload(1, BASE + SPAN / 2, SPAN / 2);
    wait_quiet();
    for (int round = 0; round < rounds; round++) begin
      if (round > 0) pulse_reset();
      fork
        random_setup(0);
        random_setup(1);
      join
      crw_log::note($sformatf("round %0d: hart 0 mseccfg 0x%0h, hart 1 mseccfg 0x%0h", round,
                              model.pmp[0].mseccfg(), model.pmp[1].mseccfg()));
      for (int i = 0; i < 600; i++) random_probe(i % 2, BASE - 32'h20, SPAN + 32'h40);
      quiet_both();
    end
  endtask
endclass

// ---------------------------------------------------------------- locks, RLB and refused writes
// Entry 20 is a locked TOR entry over pmpaddr19 to pmpaddr20. Both are
// rewritten under RLB, then RLB is cleared, its setting refused, and the
// same writes dropped. Under MML a pmpcfg write with one refused byte
// still sets the other three entries.
class crw_test_smepmp_locks extends crw_test_smepmp;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic locks(int hart);
    bit [31:0] base       = 32'h0000_d000 + 32'h1000 * hart;
    bit [3:0]  refused[3] = '{4'b1010, 4'b1011, 4'b1101};
    bit [31:0] kept;
    set_sec(hart, RLB);
    set_addr(hart, 19, base >> 2);
    set_addr(hart, 20, (base + 32'h200) >> 2);
    set_cfg(hart, 20, cfg_byte(TOR, 4'b1100));
    probe_expect(hart, CRW_PRIV_M, CRW_OP_SW, base + 32'h100, 1, "store to locked read-only TOR");

    // rewritten under RLB
    set_addr(hart, 19, (base + 32'h100) >> 2);
    set_addr(hart, 20, (base + 32'h300) >> 2);
    set_cfg(hart, 20, cfg_byte(TOR, 4'b1110));
    read_all(hart);
    probe_expect(hart, CRW_PRIV_M, CRW_OP_SW, base + 32'h200, 0, "store after the RLB rewrite");
    probe_expect(hart, CRW_PRIV_U, CRW_OP_LW, base + 32'h80, 1, "U load below the moved bound");

    // RLB cleared, then refused, and the same writes dropped
    set_sec(hart, 3'b000);
    set_sec(hart, RLB);
    expect_sec(hart, 3'b000, "RLB set with a locked entry");
    kept = model.pmp[hart].csr_read(CRW_CSR_PMPADDR0 + 19);
    set_addr(hart, 19, base >> 2);
    set_addr(hart, 20, (base + 32'h200) >> 2);
    set_cfg(hart, 20, cfg_byte(TOR, 4'b0000));
    expect_true(model.pmp[hart].csr_read(CRW_CSR_PMPADDR0 + 19) == kept, "pmpaddr below a locked TOR kept", hart);
    read_all(hart);
    probe_expect(hart, CRW_PRIV_M, CRW_OP_SW, base + 32'h2fc, 0, "store inside the kept region");
    probe_expect(hart, CRW_PRIV_M, CRW_OP_SW, base + 32'h300, 0, "M store above the kept region");
    probe_expect(hart, CRW_PRIV_U, CRW_OP_SW, base + 32'h300, 1, "U store above the kept region");

    // entry 19 keeps a writable configuration byte
    set_cfg(hart, 19, cfg_byte(NA4, 4'b0100));
    h[hart].csr_check(CRW_CSR_PMPCFG0 + 4);
    probe_expect(hart, CRW_PRIV_U, CRW_OP_LW, base + 32'h100, 0, "U load of the NA4 word of entry 19");

    // one refused byte beside three that apply
    set_sec(hart, MML);
    set_addr(hart, 24, napot(base + 32'h400, 64));
    set_addr(hart, 25, napot(base + 32'h440, 64));
    set_addr(hart, 26, napot(base + 32'h480, 64));
    set_addr(hart, 27, napot(base + 32'h4c0, 64));
    kept = model.pmp[hart].csr_read(CRW_CSR_PMPCFG0 + 6);
    h[hart].csr_write(CRW_CSR_PMPCFG0 + 6, {cfg_byte(NAPOT, 4'b0110), cfg_byte(NAPOT, 4'b1111),
                                            cfg_byte(NAPOT, 4'b0010), cfg_byte(NAPOT, 4'b1001)});
    expect_true(model.pmp[hart].csr_read(CRW_CSR_PMPCFG0 + 6) ==
                {cfg_byte(NAPOT, 4'b0110), cfg_byte(NAPOT, 4'b1111), cfg_byte(NAPOT, 4'b0010), kept[7:0]},
                "refused byte kept, others applied", hart);
    h[hart].csr_check(CRW_CSR_PMPCFG0 + 6);
    foreach (data_ops[n]) begin
      void'(probe(hart, CRW_PRIV_M, data_ops[n], base + 32'h400 + 4 * n));
      void'(probe(hart, CRW_PRIV_U, data_ops[n], base + 32'h440 + 4 * n));
      void'(probe(hart, CRW_PRIV_M, data_ops[n], base + 32'h480 + 4 * n));
      void'(probe(hart, CRW_PRIV_U, data_ops[n], base + 32'h4c0 + 4 * n));
    end
    h[hart].wait_quiet();
    foreach (refused[n]) set_cfg(hart, 24, cfg_byte(NAPOT, refused[n]));
    h[hart].csr_check(CRW_CSR_PMPCFG0 + 6);
    set_sec(hart, RLB | MML);
    expect_sec(hart, MML, "RLB set under MML with locked entries");
    read_all(hart);
  endtask

  virtual task body();
    preload(0, 32'h0000_d000, 32'h600);
    preload(1, 32'h0000_e000, 32'h600);
    wait_quiet();
    fork
      locks(0);
      locks(1);
    join
  endtask
endclass

// ---------------------------------------------------------------- reset clears the sticky bits
// Both harts run traffic under MML and MMWP with locked entries, reset
// arrives in mid-traffic, and an M and a U access wait for the first cycle
// after reset, when every entry is OFF and mseccfg is 0.
class crw_test_smepmp_reset extends crw_test_smepmp;
  localparam bit [31:0] BASE = 32'h0000_b000;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic setup(int hart);
    set_sec(hart, RLB | MML);
    for (int e = 0; e <= LAST; e++) set_addr(hart, e, napot(BASE + 32'h40 * e, 64));
    for (int e = 0; e <= LAST; e++) set_cfg(hart, e, cfg_byte(NAPOT, 4'(e)));
    set_sec(hart, MML | MMWP);
    read_all(hart);
  endtask

  virtual task body();
    crw_op first[2][2];
    preload(0, BASE, 32'h800);
    wait_quiet();
    for (int round = 0; round < 3; round++) begin
      fork
        setup(0);
        setup(1);
      join
      for (int i = 0; i < 300; i++) random_probe(i % 2, BASE - 32'h40, 32'h880);
      env.cycles($urandom_range(20, 120));

      crw_reset_ctl::hold       = 4 + $urandom_range(0, 3);
      crw_reset_ctl::assert_req = 1;
      while (!env.in_reset) env.cycles(1);
      h[0].prog.delete();
      h[1].prog.delete();
      for (int k = 0; k < 2; k++) begin
        first[k][0] = probe(k, CRW_PRIV_M, (k ^ round[0]) ? CRW_OP_SW : CRW_OP_LW, BASE + 32'h40 * (round + 3));
        first[k][1] = probe(k, CRW_PRIV_U, CRW_OP_LW, BASE + 32'h40 * (round + 3));
      end
      while (env.in_reset) env.cycles(1);
      wait_quiet();
      for (int k = 0; k < 2; k++) begin
        crw_log::checks++;
        if (h[k].first_accept_wait < 0 || h[k].first_accept_wait > 3)
          crw_log::fail("first request after reset", k, 0, "-", 0, "accepted by the third cycle",
                        $sformatf("cycle %0d", h[k].first_accept_wait));
        expect_true(!first[k][0].exp_fault, "M access after reset allowed by the model", k, first[k][0].addr);
        expect_true(first[k][1].exp_fault, "U access after reset denied by the model", k, first[k][1].addr);
        expect_sec(k, 3'b000, "mseccfg after reset");
        read_all(k);
      end
    end
  endtask
endclass

// ---------------------------------------------------------------- new values in the next cycle
// The steps of pmp_next_cycle on entries 30 and 31 and on mseccfg: each
// write is followed in the very next cycle by an access whose outcome it
// changes.
class crw_test_smepmp_next_cycle extends crw_test_pmp_next_cycle;
  localparam bit [7:0] NAPOT_R    = 8'h19;
  localparam bit [7:0] NAPOT_RW   = 8'h1b;
  localparam bit [7:0] NAPOT_RWX  = 8'h1f;
  localparam bit [7:0] NAPOT_W    = 8'h1a;

  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    preload(0, REGION_A, 32'hc00);
    drain(0);
    for (int k = 0; k < 2; k++) begin
      bit [31:0] a = REGION_A + 16 * k;
      bit [31:0] b = REGION_B + 16 * k;
      h[k].gap_pct = 0;
      h[k].csr_write(CRW_CSR_PMPADDR0 + 31, napot(REGION_A, 1024));
      h[k].csr_write(CRW_CSR_PMPADDR0 + 30, napot(REGION_B, 1024));

      // entry 31 grants U mode, turns read-only, then moves away
      step(k, CRW_PRIV_U, CRW_OP_LW, a, CRW_CSR_PMPCFG7, {NAPOT_RW, 24'h0});
      step(k, CRW_PRIV_U, CRW_OP_SW, a + 4, CRW_CSR_PMPCFG7, {NAPOT_R, 24'h0});
      step(k, CRW_PRIV_U, CRW_OP_LW, a + 8, CRW_CSR_PMPADDR31, napot(REGION_L, 1024));

      // MMWP denies M mode without a match from the next cycle
      step(k, CRW_PRIV_M, CRW_OP_LW, REGION_A + 32'h200 + 4 * k, CRW_CSR_MSECCFG, 32'h2);

      // MML turns the unlocked entry 30 into a U-mode rule, then a shared one
      h[k].csr_write(CRW_CSR_PMPCFG7, {8'h00, NAPOT_RWX, 16'h0});
      step(k, CRW_PRIV_M, CRW_OP_LW, b, CRW_CSR_MSECCFG, 32'h3);
      step(k, CRW_PRIV_M, CRW_OP_SW, b + 4, CRW_CSR_PMPCFG7, {8'h00, NAPOT_W, 16'h0});
      step(k, CRW_PRIV_U, CRW_OP_SW, b + 8, CRW_CSR_PMPCFG7, {8'h00, NAPOT_RWX, 16'h0});
    end
  endtask
endclass

// ---------------------------------------------------------------- CSRs of entries 32 to 63
// All-ones writes to the first and last pmpcfg and pmpaddr numbers of
// entries 32 to 63, each followed by a read, then every real register read
// back. Entries 0, 16 and 31 are set up so that a write landing on pmpcfg0,
// pmpcfg7, pmpaddr0, pmpaddr16 or pmpaddr31 changes an access outcome.
class crw_test_pmp_upper_entries extends crw_test_smepmp;
  localparam bit [31:0] BASE        = 32'h0000_8000;
  localparam bit [11:0] ZERO[4]     = '{12'h3a8, 12'h3af, 12'h3d0, 12'h3ef};
  localparam bit [11:0] UNMAPPED[3] = '{12'h39f, 12'h3f0, 12'h7bf};

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic setup(int hart, bit [2:0] modes);
    set_sec(hart, modes);
    set_addr(hart, 0, napot(BASE, 256));
    set_addr(hart, 16, napot(BASE + 32'h100, 256));
    set_addr(hart, LAST, napot(BASE + 32'h200, 256));
    set_cfg(hart, 0, cfg_byte(NAPOT, 4'b0100));
    set_cfg(hart, 16, cfg_byte(NAPOT, 4'b0110));
    set_cfg(hart, LAST, cfg_byte(NAPOT, 4'b0000));
    read_all(hart);
  endtask

  task automatic access(int hart, bit write, bit [11:0] addr);
    bit [31:0] rdata;
    bit        error;
    bit [31:0] old_value = model.pmp[hart].csr_read(addr);
    bit        known     = model.pmp[hart].csr_known(addr);
    h[hart].csr_access(write, addr, 32'hffff_ffff, rdata, error);
    expect_true(error == !known, "CSR error response", hart, {20'd0, addr}, known ? "no error" : "error",
                error ? "error" : "no error");
    expect_true(rdata == old_value, write ? "CSR write returns the old value" : "CSR read", hart, {20'd0, addr},
                $sformatf("0x%08h", old_value), $sformatf("0x%08h", rdata));
  endtask

  // The model outcome of each probe is fixed by entries 0, 16 and 31 alone
  task automatic probes(int hart, bit mml);
    probe_expect(hart, CRW_PRIV_U, CRW_OP_LW, BASE + 32'h10, 0, "U load of entry 0");
    probe_expect(hart, CRW_PRIV_U, CRW_OP_SW, BASE + 32'h14, 1, "U store to entry 0");
    probe_expect(hart, CRW_PRIV_U, CRW_OP_SW, BASE + 32'h110, 0, "U store to entry 16");
    probe_expect(hart, CRW_PRIV_U, CRW_OP_LW, BASE + 32'h210, 1, "U load of entry 31");
    probe_expect(hart, CRW_PRIV_M, CRW_OP_LW, BASE + 32'h214, mml, "M load of entry 31");
    probe_expect(hart, CRW_PRIV_U, CRW_OP_LW, BASE + 32'h310, 1, "U load without a match");
    for (int i = 0; i < 100; i++) random_probe(hart, BASE - 32'h20, 32'h340);
    h[hart].wait_quiet();
  endtask

  task automatic one_hart(int hart, bit [2:0] modes);
    setup(hart, modes);
    probes(hart, modes[0]);
    foreach (ZERO[n]) begin
      access(hart, 1, ZERO[n]);
      access(hart, 0, ZERO[n]);
    end
    foreach (UNMAPPED[n]) access(hart, 1, UNMAPPED[n]);
    read_all(hart);
    probes(hart, modes[0]);
  endtask

  virtual task body();
    preload(0, BASE, 32'h400);
    wait_quiet();
    for (int phase = 0; phase < 2; phase++) begin
      if (phase > 0) pulse_reset();
      fork
        one_hart(0, phase ? MML : 3'b000);
        one_hart(1, phase ? 3'b000 : MML);
      join
    end
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_smepmp(string name, crw_env env);
  case (name)
    "smepmp_modes":     begin crw_test_smepmp_modes t = new(env);     return t; end
    "smepmp_split":     begin crw_test_smepmp_split t = new(env);     return t; end
    "smepmp_tor0":      begin crw_test_smepmp_tor0 t = new(env);      return t; end
    "smepmp_two_harts": begin crw_test_smepmp_two_harts t = new(env); return t; end
    "smepmp_locks":     begin crw_test_smepmp_locks t = new(env);     return t; end
    "smepmp_reset":     begin crw_test_smepmp_reset t = new(env);     return t; end
    "smepmp_next_cycle": begin crw_test_smepmp_next_cycle t = new(env); return t; end
    "pmp_upper_entries": begin crw_test_pmp_upper_entries t = new(env); return t; end
    default: return null;
  endcase
endfunction
