// ============================================================================
// crw_tests_gate.svh : ECC test sized for the netlist
// ============================================================================

// ---------------------------------------------------------------- injection and scrubbing
// Needs no RAM backdoor. Every error comes from the injection of a hart, and
// every check is made at the ports. Both harts arm in one cycle, hart 0 a
// single-bit and hart 1 a double-bit injection, and each stores a word. The
// other hart reads it back: the CE word returns its data and is written back,
// the UE word faults, and the record and counters follow. Then hart 1 arms a
// single-bit and hart 0 a double-bit injection into two more words, which
// no agent reads. Scrubbing runs at the shortest interval for two full
// passes over all 8 banks x 4096 rows, with PASSES read in every cycle. The
// first pass must find the CE word and write it back, and each pass must
// find both UE words. Loads after the passes find the CE word clean and the
// UE word still uncorrectable.
class crw_test_ecc_gate extends crw_test_ecc;
  localparam int        PASS_CYCLES = ROWS;
  localparam int        PASS_SLACK  = 3;
  localparam int        ROW_FIRST   = 256;
  localparam bit [31:0] PASSES_ONE  = 32'h0001_0000;

  typedef struct {
    bit [31:0] addr;
    bit [31:0] data;
    bit [38:0] mask;
    bit [31:0] arm;
  } crw_injected_t;

  function new(crw_env env);
    super.new(env);
  endfunction

  // ------------------------------------------------------------- words
  // Distinct banks and rows, none in the first rows of a bank, because
  // scrubbing is stopped a few cycles into the third pass.
  function void pick_words(output bit [31:0] addr[4]);
    int banks[$];
    int rows[$];
    for (int b = 0; b < BANKS; b++) banks.push_back(b);
    banks.shuffle();
    while (rows.size() < 4) begin
      int r = $urandom_range(ROW_FIRST, ROWS - 1);
      if (!(r inside {rows})) rows.push_back(r);
    end
    for (int i = 0; i < 4; i++) addr[i] = word_at(banks[i], rows[i]);
  endfunction

  function bit [31:0] arm_value(int a, int b, bit dbl);
    return INJ_ARM | 32'(a) | (32'(b) << 8) | (dbl ? INJ_DOUBLE : 0);
  endfunction

  // ------------------------------------------------------------- injection
  // Both harts write eccinj in one cycle, then each stores its word
  task automatic inject_pair(string what, bit [31:0] addr0, bit [31:0] addr1, bit dbl1,
                             output crw_injected_t word[2]);
    bit [31:0] old[2];
    bit        error[2];
    longint    c;
    for (int k = 0; k < 2; k++) begin
      bit dbl = (k == 1) ? dbl1 : !dbl1;
      int a   = $urandom_range(0, 38);
      int b   = a;
      if (dbl) while (b == a) b = $urandom_range(0, 38);
      word[k].addr = (k == 0) ? addr0 : addr1;
      word[k].data = model.fresh_value(word[k].addr, 4);
      word[k].mask = dbl ? flip_mask(a, b) : flip_mask(a);
      word[k].arm  = arm_value(a, b, dbl);
    end

    c = crw_log::now + 2;
    fork
      csr_at(0, c, 1, CRW_CSR_ECCINJ, word[0].arm, old[0], error[0]);
      csr_at(1, c, 1, CRW_CSR_ECCINJ, word[1].arm, old[1], error[1]);
    join
    for (int k = 0; k < 2; k++) begin
      expect_true(!error[k], {what, ": eccinj write answered with error"}, k, 0, "no error", "error");
      csr_expect(k, CRW_CSR_ECCINJ, 32'hffff_ffff, (word[k].arm & INJ_RW) | INJ_ARM, {what, ": eccinj armed"});
    end

    for (int k = 0; k < 2; k++) begin
      h[k].push(st(CRW_OP_SW, word[k].addr, word[k].data));
      h[k].push(fence(4'b0001, 4'b0001));
    end
    for (int k = 0; k < 2; k++) h[k].wait_quiet();
    for (int k = 0; k < 2; k++) begin
      csr_expect(k, CRW_CSR_ECCINJ, 32'hffff_ffff, (word[k].arm & INJ_RW) | INJ_DONE, {what, ": eccinj applied"});
      known[word[k].addr] = word[k].data;
      crw_log::note($sformatf("%s: hart %0d stored 0x%08h at 0x%05h with flip mask 0x%010h", what, k,
                              word[k].data, word[k].addr, word[k].mask));
    end
  endtask

  // ------------------------------------------------------------- read back
  task automatic read_clean(string what, int hart, crw_injected_t word);
    crw_op o = ld(CRW_OP_LW, word.addr);
    h[hart].exec(o);
    check_fault(what, o, 0, 0);
    check_value(what, hart, o, word.data, o.rdata);
  endtask

  task automatic read_ue(string what, int hart, crw_injected_t word);
    crw_op o = ld(CRW_OP_LW, word.addr);
    h[hart].exec(o);
    check_fault(what, o, 1, CRW_CAUSE_LD_ACC);
  endtask

  function int passes_last(crw_csr_trace tr);
    longint k;
    if (!tr.value.last(k)) return 0;
    return tr.value[k][31:16];
  endfunction

  function bit [6:0] syndrome_of(crw_injected_t word);
    return crw_ecc_code::mask_syndrome(word.mask);
  endfunction

  // ------------------------------------------------------------- test
  virtual task body();
    bit [31:0]     addr[4];
    crw_injected_t first[2];
    crw_injected_t second[2];
    crw_injected_t ue_first;
    crw_csr_trace  tr = new();
    bit [31:0]     value;
    bit [31:0]     rec;
    longint        c;
    longint        one;
    longint        two;
    longint        give_up;

    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    pick_words(addr);
    csr_wr(0, CRW_CSR_ECCCTL, CTL_CEIE | CTL_UEIE);
    clear_errors(0);
    check_errors(1, "start", 0, 0, 0, 0);

    // single bit by hart 0, two bits by hart 1
    inject_pair("first injection", addr[0], addr[1], 1, first);

    // CE read by hart 1, then the UE read by hart 0 replaces it with OVF
    read_clean("load of the CE word", 1, first[0]);
    check_errors(0, "CE load", rec_of(0, 0, 1, syndrome_of(first[0])), first[0].addr, 1, 0);
    read_clean("load of the CE word after its write-back", 1, first[0]);
    check_errors(0, "CE load after the write-back", rec_of(0, 0, 1, syndrome_of(first[0])), first[0].addr, 1, 0);
    read_ue("load of the UE word", 0, first[1]);
    check_errors(1, "UE load", rec_of(1, 1, 0, syndrome_of(first[1])), first[1].addr, 1, 1);
    expect_true(irq_at(crw_log::now) === 1'b1, "ecc_irq with a UE recorded and UEIE set", 0, first[1].addr, "1",
                $sformatf("%b", irq_at(crw_log::now)));

    // two bits by hart 0, single bit by hart 1, left for the scrubber
    inject_pair("second injection", addr[2], addr[3], 0, second);
    clear_errors(0);
    csr_wr(0, CRW_CSR_ECCSCRUB, 0);
    csr_expect(0, CRW_CSR_ECCSCRUB, 32'hffff_ffff, 0, "eccscrub before scrubbing");

    // two passes at INTERVAL 0, PASSES read by hart 1 in every cycle
    fork
      poll(1, CRW_CSR_ECCSCRUB, tr);
    join_none
    csr_now(0, 1, CRW_CSR_ECCCTL, CTL_SCRUB | CTL_CEIE | CTL_UEIE, value, c);
    give_up = c + 3 * PASS_CYCLES;
    do env.cycles(1);
    while (passes_last(tr) < 2 && crw_log::now < give_up);
    csr_wr(0, CRW_CSR_ECCCTL, CTL_CEIE | CTL_UEIE);
    stop_poll(tr);

    one = tr.first_with(c, 32'hffff_0000, PASSES_ONE);
    two = tr.first_with(c, 32'hffff_0000, 2 * PASSES_ONE);
    crw_log::note($sformatf("scrubbing set in cycle %0d, PASSES 1 from cycle %0d, 2 from cycle %0d", c, one, two));

    // On idle banks row 4095 is read in c + 4097, a cycle later in the bank
    // that made a write-back, and PASSES shows it two cycles after the read.
    expect_true(one >= c + PASS_CYCLES + 3 && one <= c + PASS_CYCLES + 3 + PASS_SLACK, "first pass on idle banks", 1, 0,
                $sformatf("PASSES 1 from cycle %0d to %0d", c + PASS_CYCLES + 3, c + PASS_CYCLES + 3 + PASS_SLACK),
                $sformatf("cycle %0d", one));
    expect_true(two >= one + PASS_CYCLES - 1 && two <= one + PASS_CYCLES + PASS_SLACK, "second pass on idle banks",
                1, 0, $sformatf("PASSES 2 from %0d cycles after PASSES 1", PASS_CYCLES),
                $sformatf("%0d cycles", two - one));
    csr_expect(1, CRW_CSR_ECCSCRUB, 32'hffff_ffff, 2 * PASSES_ONE, "eccscrub after scrubbing");

    // The CE word is found in the first pass only, each UE word in both.
    // The record holds the UE of the lower row, which the scrubber reaches
    // first, with OVF.
    ue_first = (row_of(first[1].addr) < row_of(second[0].addr)) ? first[1] : second[0];
    rec      = rec_of(1, 1, AGENT_SCRUB, syndrome_of(ue_first));
    check_errors(0, "after two passes", rec, ue_first.addr, 1, 4);
    expect_true(irq_at(crw_log::now) === 1'b1, "ecc_irq with a UE of the scrubber recorded", 0, ue_first.addr, "1",
                $sformatf("%b", irq_at(crw_log::now)));

    // CE written back by the scrubber, UE left in place
    read_clean("load of the scrubbed CE word", 0, second[1]);
    check_errors(0, "load of the scrubbed CE word", rec, ue_first.addr, 1, 4);
    read_ue("load of a UE word after scrubbing", 1, second[0]);
    check_errors(0, "load of a UE word after scrubbing", rec, ue_first.addr, 1, 5);

    csr_wr(0, CRW_CSR_ECCCTL, 0);
    repair(first[1].addr);
    repair(second[0].addr);
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_gate(string name, crw_env env);
  case (name)
    "ecc_gate": begin crw_test_ecc_gate t = new(env); return t; end
    default:    return null;
  endcase
endfunction
