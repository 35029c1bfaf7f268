// ============================================================================
// crw_tests_ecc.svh : SECDED, scrubbing and initialization tests
// ============================================================================

// ---------------------------------------------------------------- CSR trace
// One read per cycle of one register on one hart port, keyed by the cycle of
// the request, so each value is the register as it was in that cycle.
class crw_csr_trace;
  bit [31:0] value[longint];
  bit        error[longint];
  bit        stop;
  bit        running;
  longint    first;
  longint    last;

  function bit has(longint cycle);
    return value.exists(cycle);
  endfunction

  // First cycle at or after from in which (value & m) == v, or -1
  function longint first_with(longint from, bit [31:0] m, bit [31:0] v);
    longint c = from;
    if (!value.exists(c) && !value.next(c)) return -1;
    do if ((value[c] & m) == v) return c; while (value.next(c));
    return -1;
  endfunction
endclass

// ---------------------------------------------------------------- shared steps
class crw_test_ecc extends crw_test_rules;
  localparam bit [31:0] ECC_AREA   = 32'h0000_8000;
  localparam int        INIT_ROWS  = 4096;
  localparam int        ROWS       = 4096;
  localparam int        BANKS      = 8;

  localparam bit [31:0] CTL_SCRUB  = 32'h0000_0001;
  localparam bit [31:0] CTL_CEIE   = 32'h0000_0002;
  localparam bit [31:0] CTL_UEIE   = 32'h0000_0004;
  localparam bit [31:0] CTL_INIT   = 32'h8000_0000;
  localparam bit [31:0] REC_VALID  = 32'h0000_0001;
  localparam bit [31:0] REC_UE     = 32'h0000_0002;
  localparam bit [31:0] REC_OVF    = 32'h0000_0004;
  localparam bit [31:0] REC_MASK   = 32'h0000_7f1f;
  localparam bit [31:0] INJ_DOUBLE = 32'h0001_0000;
  localparam bit [31:0] INJ_DONE   = 32'h4000_0000;
  localparam bit [31:0] INJ_ARM    = 32'h8000_0000;
  localparam bit [31:0] INJ_RW     = 32'h0001_3f3f;
  localparam bit [31:0] SCRUB_RST  = 32'h0000_03ff;

  localparam int        AGENT_DMA   = 2;
  localparam int        AGENT_SCRUB = 3;

  int     cases[string];
  int     warned;

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 200000;
  endfunction

  // ------------------------------------------------------------- geometry
  function int bank_of(bit [31:0] addr);
    return addr[4:2];
  endfunction

  function int row_of(bit [31:0] addr);
    return addr[16:5];
  endfunction

  function bit [31:0] word_at(int bank, int row);
    return {15'd0, 12'(row), 3'(bank), 2'b00};
  endfunction

  // ------------------------------------------------------------- RAM backdoor
  function bit [38:0] cw_read(bit [31:0] addr);
    if (env.bd == null && warned++ == 0)
      crw_log::fail("TCM backdoor", -1, 0, "ram", addr, "a build with the backdoor", "none");
    return env.bd_read_cw(addr);
  endfunction

  function bit [38:0] flip_mask(int a, int b = -1);
    bit [38:0] m = 0;
    if (a >= 0 && a < 39) m[a] = 1'b1;
    if (b >= 0 && b < 39) m[b] = 1'b1;
    return m;
  endfunction

  // Flips one or two bits of a word between edges and returns the codeword
  // as it is left in the RAM
  task automatic plant(bit [31:0] addr, int a, int b, output bit [38:0] planted);
    @(h[0].vif.cb);
    #0.5;
    env.bd_flip(addr, a);
    if (b >= 0 && b != a) env.bd_flip(addr, b);
    planted = cw_read(addr);
  endtask

  // ------------------------------------------------------------- interrupt
  function logic irq_at(longint cycle);
    return env.irq_mon.level_at(cycle);
  endfunction

  // ------------------------------------------------------------- CSR port
  // A request presented in cycle `cycle`, which must lie ahead, answered in
  // the next cycle with the value the register held before it
  task automatic csr_at(int hart, longint cycle, bit write, bit [11:0] addr, bit [31:0] wdata,
                        output bit [31:0] rdata, output bit error);
    virtual crw_hart_if vif = h[hart].vif;
    if (crw_log::now >= cycle) crw_log::fail("ECC CSR request planned in a past cycle", hart, 0, "csr", {20'd0, addr},
                                             $sformatf("cycle after %0d", crw_log::now), $sformatf("cycle %0d", cycle));
    if (crw_log::now < cycle - 1) step_to(cycle - 1);
    vif.csr_req_valid = 1'b1;
    vif.csr_req_write = write;
    vif.csr_req_addr  = addr;
    vif.csr_req_wdata = wdata;
    step_to(cycle);
    vif.csr_req_valid = 1'b0;
    crw_log::checks++;
    if (vif.cb.csr_req_ready !== 1'b1)
      crw_log::fail("ECC CSR request refused", hart, 0, write ? "csrw" : "csrr", {20'd0, addr}, "ready", "not ready");
    step_to(cycle + 1);
    crw_log::checks++;
    if (vif.cb.csr_rsp_valid !== 1'b1) begin
      crw_log::fail("ECC CSR response", hart, 0, write ? "csrw" : "csrr", {20'd0, addr},
                    "response one cycle after the request", "none");
      rdata = 0;
      error = 1;
      return;
    end
    rdata = vif.cb.csr_rsp_rdata;
    error = vif.cb.csr_rsp_error;
  endtask

  // Request in the next cycle
  task automatic csr_now(int hart, bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                         output longint cycle);
    bit error;
    step_to(crw_log::now + 1);
    cycle = crw_log::now + 1;
    csr_at(hart, cycle, write, addr, wdata, rdata, error);
    crw_log::checks++;
    if (error) crw_log::fail("ECC CSR answered with error", hart, 0, write ? "csrw" : "csrr", {20'd0, addr},
                             "no error", "error");
  endtask

  task automatic csr_rd(int hart, bit [11:0] addr, output bit [31:0] value);
    longint c;
    csr_now(hart, 0, addr, 0, value, c);
  endtask

  task automatic csr_wr(int hart, bit [11:0] addr, bit [31:0] value);
    bit [31:0] old;
    longint    c;
    csr_now(hart, 1, addr, value, old, c);
  endtask

  task automatic csr_expect(int hart, bit [11:0] addr, bit [31:0] m, bit [31:0] expected, string what);
    bit [31:0] value;
    csr_rd(hart, addr, value);
    crw_log::checks++;
    if ((value & m) !== (expected & m))
      crw_log::fail(what, hart, 0, "csrr", {20'd0, addr}, $sformatf("0x%08h", expected & m),
                    $sformatf("0x%08h", value & m));
  endtask

  // One read per cycle from the next cycle until tr.stop is set
  task automatic poll(int hart, bit [11:0] addr, crw_csr_trace tr);
    virtual crw_hart_if vif = h[hart].vif;
    tr.running = 1;
    tr.stop    = 0;
    step_to(crw_log::now + 1);
    tr.first = crw_log::now + 1;
    vif.csr_req_valid = 1'b1;
    vif.csr_req_write = 1'b0;
    vif.csr_req_addr  = addr;
    vif.csr_req_wdata = 0;
    forever begin
      step_to(crw_log::now + 1);
      if (crw_log::now - 1 >= tr.first) begin
        if (vif.cb.csr_rsp_valid === 1'b1) begin
          tr.value[crw_log::now - 1] = vif.cb.csr_rsp_rdata;
          tr.error[crw_log::now - 1] = vif.cb.csr_rsp_error;
        end else begin
          crw_log::fail("ECC CSR response", hart, 0, "csrr", {20'd0, addr}, "response one cycle after the request",
                        $sformatf("none for the request of cycle %0d", crw_log::now - 1));
        end
      end
      if (tr.stop) break;
    end
    vif.csr_req_valid = 1'b0;
    tr.last = crw_log::now;
    step_to(crw_log::now + 1);
    if (vif.cb.csr_rsp_valid === 1'b1) tr.value[tr.last] = vif.cb.csr_rsp_rdata;
    tr.running = 0;
  endtask

  task automatic stop_poll(crw_csr_trace tr);
    tr.stop = 1;
    while (tr.running) @(h[0].vif.cb);
    #0.5;
  endtask

  function bit [31:0] rec_of(bit ue, bit ovf, int agent, bit [6:0] syndrome);
    return REC_VALID | (ue ? REC_UE : 0) | (ovf ? REC_OVF : 0) | (32'(agent) << 3) | (32'(syndrome) << 8);
  endfunction

  function string rec_text(bit [31:0] rec);
    if (!rec[0]) return $sformatf("0x%08h (empty)", rec);
    return $sformatf("0x%08h (%s%s agent %0d syndrome 0x%02h)", rec, rec[1] ? "UE" : "CE", rec[2] ? " OVF" : "",
                     rec[4:3], rec[14:8]);
  endfunction

  function bit [31:0] addr_field(bit [31:0] addr);
    return {15'd0, addr[16:2], 2'b00};
  endfunction

  // Clears the record and both counters. A clearing write in c lowers
  // ecc_irq in c + 2.
  task automatic clear_errors(int hart);
    bit [31:0] old;
    longint    c;
    csr_now(hart, 1, CRW_CSR_ECCREC, REC_VALID, old, c);
    csr_wr(hart, CRW_CSR_ECCCNT, 0);
    wait_edge(c + 2);
    crw_log::checks++;
    if (irq_at(c + 2) !== 1'b0 || (irq_at(c) === 1'b1 && irq_at(c + 1) !== 1'b1))
      crw_log::fail("ecc_irq not lowered exactly two cycles after the record was cleared", hart, 0, "irq", 0,
                    $sformatf("%0d in %0d, 0 in %0d", irq_at(c), c + 1, c + 2),
                    $sformatf("%b in %0d, %b in %0d", irq_at(c + 1), c + 1, irq_at(c + 2), c + 2));
    else if (irq_at(c) === 1'b1) count_case("ecc_irq lowered by a clear");
  endtask

  task automatic check_errors(int hart, string what, bit [31:0] rec, bit [31:0] addr, int ce, int ue);
    bit [31:0] value;
    csr_rd(hart, CRW_CSR_ECCREC, value);
    crw_log::checks++;
    if ((value & REC_MASK) !== rec)
      crw_log::fail({what, ": error record"}, hart, 0, "csrr", addr, rec_text(rec), rec_text(value & REC_MASK));
    csr_rd(hart, CRW_CSR_ECCADDR, value);
    crw_log::checks++;
    if (value !== (rec[0] ? addr_field(addr) : 32'h0))
      crw_log::fail({what, ": error address"}, hart, 0, "csrr", addr,
                    $sformatf("0x%08h", rec[0] ? addr_field(addr) : 32'h0), $sformatf("0x%08h", value));
    csr_rd(hart, CRW_CSR_ECCCNT, value);
    crw_log::checks++;
    if (value !== {16'(ue), 16'(ce)})
      crw_log::fail({what, ": error counters"}, hart, 0, "csrr", addr, $sformatf("CE %0d UE %0d", ce, ue),
                    $sformatf("CE %0d UE %0d", value[15:0], value[31:16]));
  endtask

  // ------------------------------------------------------------- initialization
  // INIT written in cycle w: rows are written in w + 1 to w + 4096, so INIT
  // reads 1 in w + 4096 and 0 in w + 4097.
  task automatic init_tcm(int hart, bit [31:0] ctl, output longint w);
    bit [31:0] value;
    bit        error;
    csr_now(hart, 1, CRW_CSR_ECCCTL, ctl | CTL_INIT, value, w);
    init_end(w);
  endtask

  // INIT read in the last cycle of the initialization written in w and in
  // the cycle after it, one request on each port
  task automatic init_end(longint w);
    bit [31:0] last;
    bit [31:0] after;
    bit        error[2];
    fork
      csr_at(0, w + INIT_ROWS, 0, CRW_CSR_ECCCTL, 0, last, error[0]);
      csr_at(1, w + INIT_ROWS + 1, 0, CRW_CSR_ECCCTL, 0, after, error[1]);
    join
    expect_true(last[31] === 1'b1, "INIT not read as 1 in the last cycle of the initialization", 0,
                32'(w + INIT_ROWS), "1", $sformatf("eccctl 0x%08h", last));
    expect_true(after[31] === 1'b0, "INIT not read as 0 in the cycle after the initialization", 1,
                32'(w + INIT_ROWS + 1), "0", $sformatf("eccctl 0x%08h", after));
    step_to(crw_log::now + 1);
  endtask

  // Whole TCM reads as zero codewords through the backdoor
  function int zero_rows_missing(output bit [31:0] first_addr, output bit [38:0] first_cw);
    int bad = 0;
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        bit [38:0] cw = cw_read(word_at(b, r));
        if (cw != 0) begin
          if (bad == 0) begin
            first_addr = word_at(b, r);
            first_cw   = cw;
          end
          bad++;
        end
      end
    end
    return bad;
  endfunction

  // ------------------------------------------------------------- word checks
  function void expect_cw(string what, bit [31:0] addr, bit [38:0] expected);
    bit [38:0] cw = cw_read(addr);
    crw_log::checks++;
    if (cw !== expected)
      crw_log::fail(what, -1, 0, "ram", addr, $sformatf("codeword 0x%010h", expected), $sformatf("codeword 0x%010h", cw));
  endfunction

  function void expect_clean(string what, bit [31:0] addr, bit [31:0] data);
    expect_cw(what, addr, crw_ecc_code::encode(data));
  endfunction

  // Poisoned word whose bytes in m hold data
  function void expect_poison(string what, bit [31:0] addr, bit [3:0] m, bit [31:0] data);
    bit [38:0] cw = cw_read(addr);
    bit        ok = crw_ecc_code::syndrome(cw) == 7'h7f;
    for (int i = 0; i < 4; i++) if (m[i] && cw[8*i +: 8] != data[8*i +: 8]) ok = 0;
    crw_log::checks++;
    if (!ok)
      crw_log::fail(what, -1, 0, "ram", addr, $sformatf("poisoned word (syndrome 0x7f) with bytes %b = 0x%08h", m, data),
                    $sformatf("codeword 0x%010h syndrome 0x%02h", cw, crw_ecc_code::syndrome(cw)));
  endfunction

  function void count_case(string name);
    if (!cases.exists(name)) cases[name] = 0;
    cases[name]++;
  endfunction

  // Every named case must have been reached
  function void expect_cases(string names[$]);
    foreach (names[i]) begin
      int n = cases.exists(names[i]) ? cases[names[i]] : 0;
      expect_true(n > 0, {"case never reached: ", names[i]}, 0, 0, "one or more", "none");
      crw_log::note($sformatf("case %s: %0d", names[i], n));
    end
  endfunction

  // ------------------------------------------------------------- DMA beats
  task automatic dma_beat(bit [31:0] addr, bit [7:0] strb, output crw_axi_burst b, output bit [63:0] data);
    bit [63:0] d[$];
    bit [7:0]  s[$];
    bit [31:0] base = {addr[31:3], 3'b000};
    data = {$urandom(), $urandom()};
    for (int i = 0; i < 8; i++) if (strb[i]) data[8*i +: 8] = model.fresh_byte(base + i);
    d.push_back(data);
    s.push_back(strb);
    dma.master.start_write(base, 0, 3, CRW_AXI_INCR, d, s);
    b = dma.master.last_burst;
  endtask

  task automatic dma_read(bit [31:0] addr, int beats, output crw_axi_burst b);
    dma.master.start_read({addr[31:3], 3'b000}, beats - 1, 3, CRW_AXI_INCR);
    b = dma.master.last_burst;
  endtask

  function bit [31:0] merge(bit [31:0] old, bit [3:0] m, bit [31:0] data);
    for (int i = 0; i < 4; i++) if (m[i]) old[8*i +: 8] = data[8*i +: 8];
    return old;
  endfunction

  // Byte mask of a store of op at addr within its word, data in byte lanes
  function void store_lanes(bit [4:0] op, bit [31:0] addr, bit [31:0] value, output bit [3:0] m, output bit [31:0] lanes);
    int size = crw_size(op);
    m     = 0;
    lanes = 0;
    for (int i = 0; i < size; i++) begin
      bit [1:0] at = 2'(addr[1:0] + i);
      m[at] = 1'b1;
      lanes[8*at +: 8] = value[8*i +: 8];
    end
  endfunction

  function crw_op ld(bit [4:0] op, bit [31:0] addr);
    crw_op o = mk(op, addr);
    return o;
  endfunction

  function crw_op st(bit [4:0] op, bit [31:0] addr, bit [31:0] value);
    crw_op o = mk(op, addr, value);
    o.data_delay   = 0;
    o.commit_delay = 0;
    return o;
  endfunction

  // Load and LR faults answer with zero data and cause 5
  function void check_fault(string what, crw_op o, bit fault, bit [3:0] cause);
    crw_log::checks++;
    if (o.fault !== fault || (fault && o.cause !== cause) || (fault && o.rsp_data !== 0))
      crw_log::fail(what, o.hart, o.tag, o.name(), o.addr,
                    fault ? $sformatf("fault cause %0d, data 0", cause) : "no fault",
                    $sformatf("fault %0d cause %0d data 0x%08h", o.rsp_fault, o.rsp_cause, o.rsp_data));
  endfunction

  task automatic quiet_cycles(int n);
    wait_quiet();
    env.axi.wait_idle();
    env.cycles(n);
  endtask

  // Both harts and every touched word back to plain values for the closing
  // read-back
  task automatic repair(bit [31:0] addr);
    bit [31:0] v = model.fresh_value(addr, 4);
    h[0].push(st(CRW_OP_SW, addr, v));
    drain(0);
    known[addr] = v;
  endtask
endclass

// ---------------------------------------------------------------- one error reached by every operation
// A word of a fresh row gets one flipped bit (two for the UE test) through
// the backdoor, at a random data or check position, and one operation kind
// reaches it. The hart not making the access reads eccrec in every cycle and
// the other port reads ecccnt, so the cycle in which the record and the
// counters change is known. For a read seen at the ports (load, LR) the
// error must appear exactly in t + 3, with t the grant two cycles before
// the response, and ecc_irq in t + 4 when its enable is set. For a fill,
// whose grant is not seen, it must appear by the cycle after the write grant
// (AMO response - 1, FENCE W acceptance, B). The RAM row is then read back:
// a CE is written back or overwritten by a clean codeword, a UE read is left
// in place, a partial write over a UE is poisoned.
class crw_test_ecc_ops extends crw_test_ecc;
  localparam int K_LOAD        = 0;
  localparam int K_MISALIGNED  = 1;
  localparam int K_FWD_PART    = 2;
  localparam int K_LR          = 3;
  localparam int K_SC          = 4;
  localparam int K_AMO         = 5;
  localparam int K_PARTIAL     = 6;
  localparam int K_WHOLE       = 7;
  localparam int K_DMA_READ    = 8;
  localparam int K_DMA_PARTIAL = 9;
  localparam int K_DMA_WHOLE   = 10;
  localparam int K_FWD_FULL    = 11;
  localparam int K_SCRUB       = 12;
  localparam int KINDS         = 13;
  localparam int PER_KIND      = 4;
  localparam int SETTLE        = 12;
  localparam int HOLD_COMMIT   = 16;
  localparam int SCRUB_WAIT    = 2 * 4096 + 200;

  bit    ue;
  string kind_name[KINDS] = '{"load", "misaligned load", "partly forwarded load", "LR", "SC", "AMO",
                              "partial store", "whole store", "DMA read beat", "DMA partial write beat",
                              "DMA whole write beat", "fully forwarded load", "scrub read"};
  bit [31:0] ctl;

  // expectations of one round
  int        exp_errors;
  int        exp_ce;
  int        exp_ue;
  bit [31:0] exp_rec;
  bit [31:0] exp_addr;
  longint    t_read;
  longint    t_by;
  int        first_count;
  bit        irq_enabled;

  function new(crw_env env, bit ue);
    super.new(env);
    this.ue = ue;
  endfunction

  function bit [31:0] row_word(int n, int bank);
    return ECC_AREA + 32'h20 * n + 4 * bank;
  endfunction

  task automatic flip_pair(int n, output int a, output int b);
    a = ((n / 2) % 2) ? $urandom_range(32, 38) : $urandom_range(0, 31);
    b = -1;
    if (ue) do b = $urandom_range(0, 38); while (b == a);
  endtask

  function bit [6:0] syn_of(int a, int b);
    return crw_ecc_code::column(a) ^ ((b >= 0) ? crw_ecc_code::column(b) : 7'h00);
  endfunction

  // Timing and totals of one round from the two traces
  function void judge(string what, int hart, bit [31:0] w, crw_csr_trace rec_tr, crw_csr_trace cnt_tr);
    longint f;
    bit [31:0] last_rec = rec_tr.has(rec_tr.last) ? rec_tr.value[rec_tr.last] : 32'hffff_ffff;
    if (t_read >= 0) begin
      crw_log::checks++;
      if (!rec_tr.has(t_read + 2) || rec_tr.value[t_read + 2][0] !== 1'b0 || !rec_tr.has(t_read + 3) ||
          (rec_tr.value[t_read + 3] & (REC_MASK & ~REC_OVF)) !== (exp_rec & ~REC_OVF))
        crw_log::fail({what, ": record not set exactly in t + 3"}, hart, 0, "csrr", w,
                      $sformatf("empty in %0d, %s in %0d", t_read + 2, rec_text(exp_rec & ~REC_OVF), t_read + 3),
                      $sformatf("%s, %s", rec_tr.has(t_read + 2) ? rec_text(rec_tr.value[t_read + 2]) : "none",
                                rec_tr.has(t_read + 3) ? rec_text(rec_tr.value[t_read + 3] & REC_MASK) : "none"));
      crw_log::checks++;
      if (!cnt_tr.has(t_read + 2) || cnt_tr.value[t_read + 2] !== 0 || !cnt_tr.has(t_read + 3) ||
          (ue ? cnt_tr.value[t_read + 3][31:16] : cnt_tr.value[t_read + 3][15:0]) !== 16'(first_count))
        crw_log::fail({what, ": counter not counted exactly in t + 3"}, hart, 0, "csrr", w,
                      $sformatf("0 in %0d, %0d in %0d", t_read + 2, first_count, t_read + 3),
                      $sformatf("0x%08h, 0x%08h", cnt_tr.has(t_read + 2) ? cnt_tr.value[t_read + 2] : 32'hx,
                                cnt_tr.has(t_read + 3) ? cnt_tr.value[t_read + 3] : 32'hx));
      count_case("exact record cycle");
    end
    if (t_by >= 0) begin
      crw_log::checks++;
      if (!rec_tr.has(t_by) || rec_tr.value[t_by][0] !== 1'b1)
        crw_log::fail({what, ": record not set by the cycle after the write grant"}, hart, 0, "csrr", w,
                      $sformatf("valid in cycle %0d", t_by), rec_tr.has(t_by) ? rec_text(rec_tr.value[t_by]) : "none");
    end

    // interrupt follows the record by one cycle
    f = rec_tr.first_with(rec_tr.first, REC_VALID, REC_VALID);
    crw_log::checks++;
    if (irq_at(rec_tr.first) !== 1'b0)
      crw_log::fail({what, ": ecc_irq high with the record cleared"}, hart, 0, "irq", w, "0", "1");
    if (exp_errors == 0) begin
      crw_log::checks++;
      if (f >= 0)
        crw_log::fail({what, ": error recorded without a read of the word"}, hart, 0, "csrr", w, "no record",
                      $sformatf("%s in cycle %0d", rec_text(rec_tr.value[f]), f));
      for (longint c = rec_tr.first; c <= rec_tr.last; c++) begin
        if (irq_at(c) !== 1'b0) begin
          crw_log::fail({what, ": ecc_irq without a record"}, hart, 0, "irq", w, "0", $sformatf("1 in cycle %0d", c));
          break;
        end
      end
    end else if (f >= 0) begin
      crw_log::checks++;
      if (irq_at(f) !== 1'b0 || irq_at(f + 1) !== irq_enabled || irq_at(rec_tr.last) !== irq_enabled)
        crw_log::fail({what, ": ecc_irq not registered after the record"}, hart, 0, "irq", w,
                      $sformatf("0 in %0d, %0d from %0d", f, irq_enabled, f + 1),
                      $sformatf("%b in %0d, %b in %0d, %b in %0d", irq_at(f), f, irq_at(f + 1), f + 1,
                                irq_at(rec_tr.last), rec_tr.last));
    end
    crw_log::checks++;
    if ((last_rec & REC_MASK) !== exp_rec)
      crw_log::fail({what, ": error record"}, hart, 0, "csrr", w, rec_text(exp_rec), rec_text(last_rec & REC_MASK));
  endfunction

  task automatic round(int n, int kind);
    int           hart    = n % 2;
    int           other   = 1 - hart;
    int           bank    = (3 * n + kind) % BANKS;
    bit [31:0]    w       = row_word(n, bank);
    bit [31:0]    v       = known[w];
    bit [31:0]    w2      = w + 4;
    bit [31:0]    v2      = known[w2];
    string        what    = $sformatf("%s %s round %0d", ue ? "UE" : "CE", kind_name[kind], n);
    crw_csr_trace rec_tr  = new();
    crw_csr_trace cnt_tr  = new();
    bit [38:0]    planted;
    bit [38:0]    planted2;
    int           a;
    int           b;
    int           agent   = hart;
    bit [6:0]     syn;
    bit [31:0]    final_value;
    bit [3:0]     final_mask;
    int           leave;
    bit           both;
    bit           in_w2;
    bit [31:0]    ew;
    crw_op        lr;

    flip_pair(n, a, b);
    syn         = syn_of(a, b);
    t_read      = -1;
    t_by        = -1;
    first_count = 1;
    exp_errors  = 1;
    final_value = v;
    final_mask  = 4'hf;
    leave       = 0;
    ew          = w;

    // interrupt enable of the round's kind off in every fourth round
    irq_enabled = (n % 4) != 3;
    ctl = ue ? (irq_enabled ? CTL_UEIE : CTL_CEIE) : (irq_enabled ? CTL_CEIE : CTL_UEIE);
    if (kind >= K_DMA_READ && kind != K_FWD_FULL) begin
      hart  = 0;
      other = 1;
      agent = (kind == K_SCRUB) ? AGENT_SCRUB : AGENT_DMA;
    end
    csr_wr(other, CRW_CSR_ECCCTL, ctl);
    clear_errors(other);
    if (kind == K_SCRUB) begin
      csr_wr(other, CRW_CSR_ECCSCRUB, 0);
      csr_wr(other, CRW_CSR_ECCCTL, ctl | CTL_SCRUB);
    end
    if (kind == K_SC) begin
      lr = atomic_op(CRW_OP_LR, w);
      h[hart].exec(lr);
      check_value({what, ": LR before the flip"}, hart, lr, v, lr.rdata);
    end

    fork
      poll(other, CRW_CSR_ECCREC, rec_tr);
      poll(hart, CRW_CSR_ECCCNT, cnt_tr);
    join_none
    step_to(crw_log::now + 3);

    // misaligned loads: the error in either word, or one in each
    both  = kind == K_MISALIGNED && (n / 4) % 2 == 1;
    in_w2 = kind == K_MISALIGNED && !both && (n / 2) % 2 == 1;
    if (in_w2) ew = w2;
    plant(ew, a, b, planted);
    if (both) plant(w2, $urandom_range(0, 38), -1, planted2);

    case (kind)
      K_LOAD: begin
        crw_op o = ld(CRW_OP_LW, w);
        h[hart].exec(o);
        t_read = o.t_rsp - 2;
        check_op({what, ": response not in C2 at a free bank"}, o, o.t_rsp == o.t_issue + 2, "C2",
                 $sformatf("C%0d", o.t_rsp - o.t_issue));
        if (ue) check_fault(what, o, 1, CRW_CAUSE_LD_ACC);
        else check_value(what, hart, o, v, o.rsp_data);
        leave = ue ? 2 : 0;
      end
      K_MISALIGNED: begin
        crw_op o = ld(CRW_OP_LW, w + 2);
        h[hart].exec(o);
        t_read = o.t_rsp - 2;
        check_op({what, ": response not in C2 at free banks"}, o, o.t_rsp == o.t_issue + 2, "C2",
                 $sformatf("C%0d", o.t_rsp - o.t_issue));
        if (ue) check_fault(what, o, 1, CRW_CAUSE_LD_ACC);
        else check_value(what, hart, o, {v2[15:0], v[31:16]}, o.rsp_data);
        leave = ue ? 2 : 0;
      end
      K_FWD_PART, K_FWD_FULL: begin
        bit [4:0]  sop = (kind == K_FWD_FULL) ? CRW_OP_SW : CRW_OP_SH;
        bit [31:0] sv  = model.fresh_value(w, crw_size(sop));
        crw_op     s   = st(sop, w, sv);
        crw_op     o   = ld(CRW_OP_LW, w);
        crw_op     fe  = fence(4'b0001, 4'b0001);
        bit [31:0] lanes;
        s.commit_delay = HOLD_COMMIT;
        h[hart].push(s);
        h[hart].push(o);
        h[hart].push(fe);
        h[hart].wait_done(o);
        h[hart].wait_quiet();
        t_read = o.t_rsp - 2;
        check_op({what, ": load read the bank after the store was committed"}, o,
                 !s.committed || s.t_commit > t_read, "read before the commit", "read after it");
        store_lanes(sop, w, sv, final_mask, lanes);
        final_value = merge(v, final_mask, lanes);
        if (ue && kind == K_FWD_PART) begin
          check_fault(what, o, 1, CRW_CAUSE_LD_ACC);
          first_count = 1;
          exp_errors  = 2;
          leave       = 1;
        end else begin
          check_fault(what, o, 0, 0);
          check_value(what, hart, o, (kind == K_FWD_FULL) ? sv : final_value, o.rsp_data);
        end
        if (!ue || kind == K_FWD_FULL) final_mask = 4'hf;
      end
      K_LR: begin
        crw_op o  = atomic_op(CRW_OP_LR, w);
        crw_op sc = atomic_op(CRW_OP_SC, w, model.fresh_value(w, 4));
        h[hart].exec(o);
        t_read = o.t_rsp - 2;
        if (ue) check_fault(what, o, 1, CRW_CAUSE_LD_ACC);
        else check_value(what, hart, o, v, o.rsp_data);
        env.cycles(4);
        h[hart].exec(sc);
        check_value({what, ": SC after the LR"}, hart, sc, ue ? 1 : 0, sc.rdata);
        if (!ue) final_value = sc.sdata;
        leave = ue ? 2 : 0;
      end
      K_SC: begin
        crw_op sc = atomic_op(CRW_OP_SC, w, model.fresh_value(w, 4));
        h[hart].exec(sc);
        check_value(what, hart, sc, 0, sc.rdata);
        final_value = sc.sdata;
        exp_errors  = 0;
      end
      K_AMO: begin
        bit [4:0]  ops[9] = '{CRW_OP_AMOSWAP, CRW_OP_AMOADD, CRW_OP_AMOXOR, CRW_OP_AMOAND, CRW_OP_AMOOR,
                             CRW_OP_AMOMIN, CRW_OP_AMOMAX, CRW_OP_AMOMINU, CRW_OP_AMOMAXU};
        bit [4:0]  op = ops[$urandom_range(0, 8)];
        crw_op     o  = atomic_op(op, w, (op == CRW_OP_AMOSWAP) ? model.fresh_value(w, 4) : $urandom());
        h[hart].exec(o);
        t_by = o.t_rsp - 1;
        if (ue) begin
          check_fault(what, o, 1, CRW_CAUSE_ST_ACC);
          leave = 2;
        end else begin
          check_fault(what, o, 0, 0);
          check_value(what, hart, o, v, o.rsp_data);
          final_value = crw_amo_apply(op, v, o.sdata);
        end
      end
      K_PARTIAL, K_WHOLE: begin
        bit [4:0]  sop = (kind == K_WHOLE) ? CRW_OP_SW : (($urandom_range(0, 1) == 0) ? CRW_OP_SB : CRW_OP_SH);
        bit [31:0] sa  = (sop == CRW_OP_SB) ? w + $urandom_range(0, 3) : ((sop == CRW_OP_SH) ? w + 2 * $urandom_range(0, 1) : w);
        bit [31:0] sv  = model.fresh_value(sa, crw_size(sop));
        crw_op     s   = st(sop, sa, sv);
        crw_op     fe  = fence(4'b0001, 4'b0001);
        bit [31:0] lanes;
        h[hart].push(s);
        h[hart].push(fe);
        h[hart].wait_quiet();
        check_fault(what, s, 0, 0);
        store_lanes(sop, sa, sv, final_mask, lanes);
        final_value = merge(v, final_mask, lanes);
        if (kind == K_WHOLE) exp_errors = 0;
        else t_by = fe.t_issue;
        if (ue && kind == K_PARTIAL) leave = 1;
        else final_mask = 4'hf;
      end
      K_DMA_READ: begin
        int           first = (bank / 2 > 0 && n % 2 == 1) ? bank / 2 - 1 : bank / 2;
        bit [31:0]    base  = ECC_AREA + 32'h20 * n + 8 * first;
        int           beats = 2;
        crw_axi_burst rb;
        dma_read(base, beats, rb);
        dma.master.wait_burst(rb);
        for (int k = 0; k < beats && k < rb.data.size(); k++) begin
          bit [31:0] lo = base + 8 * k;
          bit        hit = lo[31:3] == w[31:3];
          crw_log::checks++;
          if (hit && ue) begin
            if (rb.rresp[k] !== CRW_AXI_SLVERR || rb.data[k] !== 64'h0)
              crw_log::fail({what, ": beat over the UE"}, CRW_DMA, 0, "axi-read", lo, "SLVERR, data 0",
                            $sformatf("resp %0d data 0x%016h", rb.rresp[k], rb.data[k]));
          end else begin
            bit [63:0] expected = {known[lo + 4], known[lo]};
            if (rb.rresp[k] !== CRW_AXI_OKAY || rb.data[k] !== expected)
              crw_log::fail({what, ": beat"}, CRW_DMA, 0, "axi-read", lo,
                            $sformatf("OKAY, data 0x%016h", expected),
                            $sformatf("resp %0d data 0x%016h", rb.rresp[k], rb.data[k]));
          end
        end
        leave = ue ? 2 : 0;
      end
      K_DMA_PARTIAL, K_DMA_WHOLE: begin
        bit [3:0]     m    = (kind == K_DMA_WHOLE) ? 4'hf : 4'($urandom_range(1, 14));
        bit [7:0]     strb = w[2] ? {m, 4'h0} : {4'h0, m};
        crw_axi_burst wb;
        bit [63:0]    data;
        longint       at;
        dma_beat(w, strb, wb, data);
        wait_burst_edge(wb, at);
        crw_log::checks++;
        if (wb.resp !== ((ue && kind == K_DMA_PARTIAL) ? CRW_AXI_SLVERR : CRW_AXI_OKAY))
          crw_log::fail({what, ": write response"}, CRW_DMA, 0, "axi-write", w,
                        (ue && kind == K_DMA_PARTIAL) ? "SLVERR" : "OKAY", $sformatf("resp %0d", wb.resp));
        final_mask  = m;
        final_value = merge(v, m, data[32*w[2] +: 32]);
        if (kind == K_DMA_WHOLE) exp_errors = 0;
        else t_by = at;
        if (ue && kind == K_DMA_PARTIAL) leave = 1;
        else final_mask = 4'hf;
      end
      K_SCRUB: begin
        longint give_up = crw_log::now + SCRUB_WAIT;
        while (crw_log::now < give_up && rec_tr.first_with(rec_tr.first, REC_VALID, REC_VALID) < 0) env.cycles(16);
        leave = ue ? 2 : 0;
      end
    endcase
    quiet_cycles(SETTLE);
    stop_poll(rec_tr);
    stop_poll(cnt_tr);
    if (kind == K_SCRUB) csr_wr(other, CRW_CSR_ECCCTL, ctl);

    // expected record: the lowest bank wins among errors of one cycle, a
    // later one sets OVF
    exp_rec  = rec_of(ue, 0, agent, syn);
    exp_addr = ew;
    if (both) begin
      bit [6:0] syn2 = crw_ecc_code::syndrome(planted2);
      bit       w2_first = bank_of(w2) < bank_of(w);
      int       kind2 = crw_ecc_code::kind(syn2);
      first_count = (ue && kind2 == CRW_ECC_UE) || (!ue && kind2 == CRW_ECC_CE) ? 2 : 1;
      if (ue && kind2 == CRW_ECC_UE) begin
        if (w2_first) begin
          exp_rec  = rec_of(1, 1, agent, syn2);
          exp_addr = w2;
        end else exp_rec = rec_of(1, 1, agent, syn);
      end else if (!ue) begin
        if (w2_first) begin
          exp_rec  = rec_of(0, 1, agent, syn2);
          exp_addr = w2;
        end else exp_rec = rec_of(0, 1, agent, syn);
      end else begin
        exp_rec = rec_of(1, 1, agent, syn);
      end
    end
    if (exp_errors == 2) exp_rec |= REC_OVF;
    if (exp_errors == 0) begin
      exp_rec     = 0;
      first_count = 0;
    end
    judge(what, hart, exp_addr, rec_tr, cnt_tr);
    exp_ce = ue ? 0 : exp_errors;
    exp_ue = ue ? exp_errors : 0;
    if (both) begin
      exp_ce = ue ? ((crw_ecc_code::kind(crw_ecc_code::syndrome(planted2)) == CRW_ECC_CE) ? 1 : 0) : 2;
      exp_ue = ue ? ((crw_ecc_code::kind(crw_ecc_code::syndrome(planted2)) == CRW_ECC_UE) ? 2 : 1) : 0;
    end
    check_errors(other, what, exp_rec, exp_addr, exp_ce, exp_ue);

    // the word as stored
    case (leave)
      0: expect_clean({what, ": stored word"}, ew, (ew == w) ? final_value : v2);
      1: expect_poison({what, ": stored word"}, w, final_mask, final_value);
      default: expect_cw({what, ": UE left in place"}, ew, planted);
    endcase
    if (both) begin
      if (crw_ecc_code::kind(crw_ecc_code::syndrome(planted2)) == CRW_ECC_CE)
        expect_clean({what, ": second stored word"}, w2, v2);
      else expect_cw({what, ": second UE left in place"}, w2, planted2);
    end
    known[w] = final_value;
    if (exp_errors > 0) count_case(kind_name[kind]);
    else count_case({kind_name[kind], " without a read"});
    if (leave == 1) poison_kept(n, hart, w, final_mask, final_value);
    if (leave != 0 || both) begin
      repair(w);
      repair(w2);
    end
    crw_log::note($sformatf("%s: bits %0d and %0d, syndrome 0x%02h, read in %0d, %s", what, a, b, syn, t_read,
                            rec_text(exp_rec)));
  endtask

  // A poisoned word reads as UE for loads of both harts and DMA, a partial
  // write keeps the poison, and a whole-word write ends it
  task automatic poison_kept(int n, int hart, bit [31:0] w, bit [3:0] m, bit [31:0] value);
    crw_op        o0 = ld(CRW_OP_LW, w);
    crw_op        o1 = ld(CRW_OP_LBU, w + $urandom_range(0, 3));
    crw_op        sb = st(CRW_OP_SB, w + (n % 4), model.fresh_value(w + (n % 4), 1));
    crw_op        sw = st(CRW_OP_SW, w, model.fresh_value(w, 4));
    crw_op        o2 = ld(CRW_OP_LW, w);
    crw_axi_burst rb;
    bit [3:0]     sm;
    bit [31:0]    lanes;
    h[0].exec(o0);
    h[1].exec(o1);
    check_fault("load of a poisoned word", o0, 1, CRW_CAUSE_LD_ACC);
    check_fault("byte load of a poisoned word", o1, 1, CRW_CAUSE_LD_ACC);
    dma_read(w, 1, rb);
    dma.master.wait_burst(rb);
    crw_log::checks++;
    if (rb.rresp.size() < 1 || rb.rresp[0] !== CRW_AXI_SLVERR || rb.data[0] !== 0)
      crw_log::fail("DMA read of a poisoned word", CRW_DMA, 0, "axi-read", w, "SLVERR, data 0",
                    rb.rresp.size() ? $sformatf("resp %0d data 0x%016h", rb.rresp[0], rb.data[0]) : "none");
    h[hart].push(sb);
    drain(hart);
    store_lanes(CRW_OP_SB, sb.addr, sb.sdata, sm, lanes);
    expect_poison("poisoned word after a byte store", w, m | sm, merge(value, sm, lanes));
    h[hart].push(sw);
    drain(hart);
    expect_clean("poisoned word after a whole-word store", w, sw.sdata);
    h[1 - hart].exec(o2);
    check_value("load after the whole-word store", 1 - hart, o2, sw.sdata, o2.rdata);
    known[w] = sw.sdata;
    count_case("poison kept until a whole-word write");
  endtask

  // A CE recorded first, then a UE in a later cycle: the UE replaces the
  // record with OVF set, and a second CE only sets OVF
  task automatic replace_round(int n);
    bit [31:0] wc = row_word(n, 1);
    bit [31:0] wu = row_word(n, 6);
    bit [31:0] wx = row_word(n, 3);
    bit [38:0] pc;
    bit [38:0] pu;
    bit [38:0] px;
    crw_op     lc = ld(CRW_OP_LW, wc);
    crw_op     lu = ld(CRW_OP_LW, wu);
    crw_op     lx = ld(CRW_OP_LW, wx);
    int        ac = $urandom_range(0, 38);
    int        au = $urandom_range(0, 38);
    int        bu;
    do bu = $urandom_range(0, 38); while (bu == au);
    csr_wr(1, CRW_CSR_ECCCTL, CTL_CEIE | CTL_UEIE);
    clear_errors(1);
    plant(wc, ac, -1, pc);
    plant(wu, au, bu, pu);
    plant(wx, $urandom_range(0, 38), -1, px);
    h[0].exec(lc);
    h[0].exec(lu);
    h[0].exec(lx);
    check_value("CE load before the UE", 0, lc, known[wc], lc.rdata);
    check_fault("UE load after a recorded CE", lu, 1, CRW_CAUSE_LD_ACC);
    check_value("CE load after the UE", 0, lx, known[wx], lx.rdata);
    quiet_cycles(SETTLE);
    check_errors(1, "UE replacing a recorded CE", rec_of(1, 1, 0, syn_of(au, bu)), wu, 2, 1);
    repair(wu);
    count_case("UE replaces a recorded CE");
  endtask

  // An AMO whose old word is a UE still clears the other hart's reservation
  // on the granule
  task automatic amo_reservation_round(int n);
    bit [31:0] w  = row_word(n, 4);
    bit [31:0] wr = w + 4;
    bit [38:0] p;
    crw_op     lr = atomic_op(CRW_OP_LR, wr);
    crw_op     am = atomic_op(CRW_OP_AMOADD, w, 1);
    crw_op     sc = atomic_op(CRW_OP_SC, wr, model.fresh_value(wr, 4));
    int        a  = $urandom_range(0, 38);
    int        b;
    do b = $urandom_range(0, 38); while (b == a);
    h[1].exec(lr);
    // past the guard, so the AMO is not held
    wait_edge(lr.t_rsp + 70);
    plant(w, a, b, p);
    h[0].exec(am);
    check_fault("AMO over a UE", am, 1, CRW_CAUSE_ST_ACC);
    h[1].exec(sc);
    check_value("SC after the other hart's AMO over a UE to its granule", 1, sc, 1, sc.rdata);
    expect_cw("word of an AMO over a UE", w, p);
    repair(w);
    count_case("AMO over a UE clears a reservation");
  endtask

  // A poisoned half in a burst that also leaves the window answers SLVERR
  task automatic slverr_over_decerr();
    bit [31:0]    w = CRW_TCM_SIZE - 8;
    bit [38:0]    p;
    bit [63:0]    d[$];
    bit [7:0]     s[$];
    crw_axi_burst wb;
    longint       at;
    int           a = $urandom_range(0, 38);
    int           b;
    do b = $urandom_range(0, 38); while (b == a);
    plant(w, a, b, p);
    d.push_back({$urandom(), 8'h00, model.fresh_byte(w + 2), 16'h0000});
    d.push_back({$urandom(), $urandom()});
    s.push_back(8'h04);
    s.push_back(8'hff);
    dma.master.start_write(w, 1, 3, CRW_AXI_INCR, d, s);
    wb = dma.master.last_burst;
    wait_burst_edge(wb, at);
    crw_log::checks++;
    if (wb.resp !== CRW_AXI_SLVERR)
      crw_log::fail("burst with a poisoned half and a beat outside the window", CRW_DMA, 0, "axi-write", w,
                    "SLVERR", $sformatf("resp %0d", wb.resp));
    expect_poison("poisoned half at the top of the window", w, 4'b0100, {8'h00, d[0][23:16], 16'h0});
    repair(w);
    count_case("SLVERR over DECERR");
  endtask

  virtual task body();
    int rounds = KINDS * PER_KIND;
    settle(ECC_AREA, 8 * (rounds + 4));
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    for (int n = 0; n < rounds; n++) round(n, n % KINDS);
    if (ue) begin
      replace_round(rounds);
      amo_reservation_round(rounds + 1);
      slverr_over_decerr();
    end
    csr_wr(0, CRW_CSR_ECCCTL, 0);
    begin
      string names[$];
      for (int k = 0; k < KINDS; k++) begin
        if (k == K_SC || k == K_WHOLE || k == K_DMA_WHOLE) names.push_back({kind_name[k], " without a read"});
        else names.push_back(kind_name[k]);
      end
      names.push_back("exact record cycle");
      names.push_back("ecc_irq lowered by a clear");
      if (ue) begin
        names.push_back("poison kept until a whole-word write");
        names.push_back("UE replaces a recorded CE");
        names.push_back("AMO over a UE clears a reservation");
        names.push_back("SLVERR over DECERR");
      end
      expect_cases(names);
    end
  endtask
endclass

// ---------------------------------------------------------------- initialization from power-up contents
// The RAM starts with random rows, mostly not codewords. Loads and DMA reads
// of words never written answer as the decoded row allows: data (corrected
// for a CE), a load access fault or SLVERR for a UE, each read counted. The
// initialization then writes the zero codeword to every row, after which
// every word reads zero without an error, through the backdoor and through
// the harts, and a part of the TCM also through the DMA port.
class crw_test_ecc_init_random extends crw_test_ecc;
  localparam int SAMPLES = 96;

  function new(crw_env env);
    super.new(env);
    powerup_random   = 1;
    skip_readback    = 1;
    crw_log::watchdog = 120000;
  endfunction

  // Expected result of one read of a word, from its stored row
  function int expected_of(bit [31:0] addr, output bit [31:0] data);
    bit [38:0] cw = cw_read(addr);
    int        k  = crw_ecc_code::kind(crw_ecc_code::syndrome(cw));
    data = (k == CRW_ECC_UE) ? 32'h0 : crw_ecc_code::correct(cw);
    return k;
  endfunction

  virtual task body();
    bit [31:0]    seen_word[bit [31:0]];
    bit [31:0]    addrs[$];
    int           ce;
    int           ue;
    int           kinds[3];
    longint       w;
    bit [31:0]    bad_addr;
    bit [38:0]    bad_cw;
    int           bad;
    bit [31:0]    cnt_before;
    bit [31:0]    rec_before;
    crw_axi_burst rb[$];
    crw_op        all[2][$];

    for (int k = 0; k < 2; k++) h[k].gap_pct = 0;

    // distinct words, each read once, so no write-back changes a later read
    while (addrs.size() < 3 * SAMPLES) begin
      bit [31:0] a = {15'd0, 15'($urandom()), 2'b00};
      if (!seen_word.exists({a[31:3], 3'b000})) begin
        seen_word[{a[31:3], 3'b000}] = 1;
        addrs.push_back(a);
      end
    end
    for (int i = 0; i < 2 * SAMPLES; i++) begin
      crw_op     o = ld(CRW_OP_LW, addrs[i]);
      bit [31:0] data;
      int        k = expected_of(addrs[i], data);
      kinds[k]++;
      if (k == CRW_ECC_CE) ce++;
      if (k == CRW_ECC_UE) ue++;
      h[i % 2].exec(o);
      if (k == CRW_ECC_UE) check_fault("load of a power-up word with a UE", o, 1, CRW_CAUSE_LD_ACC);
      else begin
        check_fault("load of a power-up word", o, 0, 0);
        check_value("load of a power-up word", i % 2, o, data, o.rsp_data);
      end
    end
    for (int i = 2 * SAMPLES; i < 3 * SAMPLES; i++) begin
      crw_axi_burst b;
      bit [31:0]    base = {addrs[i][31:3], 3'b000};
      bit [31:0]    lo;
      bit [31:0]    hi;
      int           kl = expected_of(base, lo);
      int           kh = expected_of(base + 4, hi);
      kinds[kl]++;
      kinds[kh]++;
      ce += (kl == CRW_ECC_CE) + (kh == CRW_ECC_CE);
      ue += (kl == CRW_ECC_UE) + (kh == CRW_ECC_UE);
      dma_read(base, 1, b);
      dma.master.wait_burst(b);
      crw_log::checks++;
      if (kl == CRW_ECC_UE || kh == CRW_ECC_UE) begin
        if (b.rresp.size() < 1 || b.rresp[0] !== CRW_AXI_SLVERR || b.data[0] !== 0)
          crw_log::fail("DMA read of a power-up beat with a UE", CRW_DMA, 0, "axi-read", base, "SLVERR, data 0",
                        b.rresp.size() ? $sformatf("resp %0d data 0x%016h", b.rresp[0], b.data[0]) : "none");
      end else if (b.rresp.size() < 1 || b.rresp[0] !== CRW_AXI_OKAY || b.data[0] !== {hi, lo}) begin
        crw_log::fail("DMA read of a power-up beat", CRW_DMA, 0, "axi-read", base,
                      $sformatf("OKAY, data 0x%016h", {hi, lo}),
                      b.rresp.size() ? $sformatf("resp %0d data 0x%016h", b.rresp[0], b.data[0]) : "none");
      end
    end
    quiet_cycles(8);
    crw_log::note($sformatf("power-up reads: %0d clean, %0d CE, %0d UE", kinds[0], kinds[1], kinds[2]));
    csr_rd(0, CRW_CSR_ECCCNT, cnt_before);
    expect_true(cnt_before === {16'(ue), 16'(ce)}, "error counters after the power-up reads", 0, 0,
                $sformatf("CE %0d UE %0d", ce, ue), $sformatf("CE %0d UE %0d", cnt_before[15:0], cnt_before[31:16]));
    csr_rd(1, CRW_CSR_ECCREC, rec_before);
    expect_true(rec_before[0] === 1'b1 && rec_before[2] === 1'b1, "error record after the power-up reads", 1, 0,
                "valid with OVF", rec_text(rec_before));
    if (ce > 0) count_case("power-up CE read");
    if (ue > 0) count_case("power-up UE read");

    init_tcm(0, 0, w);
    crw_log::note($sformatf("initialization written in cycle %0d", w));
    bad = zero_rows_missing(bad_addr, bad_cw);
    expect_true(bad == 0, "rows not zero after the initialization", -1, bad_addr, "every row 0",
                $sformatf("%0d rows, first codeword 0x%010h", bad, bad_cw));

    // every word through the harts, half to each, and every eighth block
    // of 128 bytes through the DMA port
    for (int hart = 0; hart < 2; hart++) begin
      for (int a = 0; a < CRW_TCM_SIZE / 2; a += 4) begin
        crw_op o = ld(CRW_OP_LW, hart * CRW_TCM_SIZE / 2 + a);
        all[hart].push_back(o);
        h[hart].push(o);
      end
    end
    for (int a = 0; a < CRW_TCM_SIZE; a += 1024) begin
      crw_axi_burst b;
      while (dma.pending() >= 4) @(h[0].vif.cb);
      dma_read(a, 16, b);
      rb.push_back(b);
    end
    wait_quiet();
    env.axi.wait_idle();
    for (int hart = 0; hart < 2; hart++) begin
      foreach (all[hart][i]) begin
        crw_op o = all[hart][i];
        crw_log::checks++;
        if (o.fault || o.rdata !== 0) begin
          crw_log::fail("word after the initialization", hart, o.tag, o.name(), o.addr, "0, no fault",
                        $sformatf("0x%08h fault %0d cause %0d", o.rdata, o.fault, o.cause));
          break;
        end
      end
    end
    crw_log::note("whole TCM read through both harts and the DMA port");
    foreach (rb[i]) begin
      crw_log::checks++;
      foreach (rb[i].data[k]) begin
        if (rb[i].rresp[k] !== CRW_AXI_OKAY || rb[i].data[k] !== 0) begin
          crw_log::fail("DMA read after the initialization", CRW_DMA, 0, "axi-read", rb[i].addr + 8 * k, "OKAY, 0",
                        $sformatf("resp %0d data 0x%016h", rb[i].rresp[k], rb[i].data[k]));
          break;
        end
      end
    end
    quiet_cycles(4);
    csr_expect(0, CRW_CSR_ECCCNT, 32'hffff_ffff, cnt_before, "counters after reading the initialized TCM");
    csr_expect(1, CRW_CSR_ECCREC, REC_MASK, rec_before, "record after reading the initialized TCM");
    count_case("whole TCM read after the initialization");
    expect_cases('{"power-up CE read", "power-up UE read", "whole TCM read after the initialization"});
  endtask
endclass

// ---------------------------------------------------------------- initialization under traffic
// Both harts and the DMA port keep random traffic going when hart 0 writes
// INIT in cycle w. No access may be granted in w + 1 to w + 4096: no load,
// LR or AMO answers in w + 3 to w + 4098 and no B comes in w + 2 to w + 4097.
// Requests accepted before or during the initialization wait and complete
// after it, and the model checks every value against the zeroed TCM. A
// second write of INIT while it runs is ignored, so it still ends in
// w + 4096.
class crw_test_ecc_init_traffic extends crw_test_ecc;
  bit stop;

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 150000;
  endfunction

  function void fresh_ops(int hart, int first);
    for (int i = first; i < h[hart].prog.size(); i++) begin
      crw_op o = h[hart].prog[i];
      if (crw_is_store(o.op)) o.sdata = model.fresh_value(o.addr, crw_size(o.op));
      else if (o.op == CRW_OP_SC || o.op == CRW_OP_AMOSWAP) o.sdata = model.fresh_value(o.addr, 4);
    end
  endfunction

  task automatic dma_traffic(bit [31:0] base, int span, ref crw_axi_burst seen[$]);
    while (!stop) begin
      if (dma.pending() < 6) begin
        dma.random_burst(base, span, 0);
        seen.push_back(dma.master.last_burst);
      end
      env.cycles($urandom_range(0, 4));
    end
  endtask

  virtual task body();
    longint       w;
    bit [31:0]    value;
    bit [31:0]    old;
    bit           error;
    bit           error1;
    crw_op        all[2][$];
    crw_axi_burst bursts[$];
    int           waited;
    int           b_after;

    settle(CRW_TB_PRIV0, 256);
    settle(CRW_TB_PRIV1, 256);
    settle(CRW_TB_DMA, 256);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct         = 5;
      h[k].hang_limit      = 3 * INIT_ROWS;
      h[k].max_data_delay  = 4;
    end
    env.axi.bready_pct = 80;
    env.axi.rready_pct = 80;
    for (int k = 0; k < 2; k++) begin
      int first = h[k].prog.size();
      random_ops(k, k ? CRW_TB_PRIV1 : CRW_TB_PRIV0, 1024, 1500, 35, 3, 2, 10);
      fresh_ops(k, first);
      for (int i = first; i < h[k].prog.size(); i++) all[k].push_back(h[k].prog[i]);
    end
    fork
      dma_traffic(CRW_TB_DMA, 1024, bursts);
    join_none
    env.cycles($urandom_range(80, 400));

    step_to(crw_log::now + 1);
    w = crw_log::now + 2;
    fork
      csr_at(0, w, 1, CRW_CSR_ECCCTL, CTL_INIT, old, error);
      csr_at(1, w + 1, 0, CRW_CSR_ECCCTL, 0, value, error1);
    join
    crw_log::note($sformatf("INIT written in cycle %0d", w));
    expect_true(old[31] === 1'b0 && value[31] === 1'b1, "INIT not read as 1 from the cycle after its write", 1, 0,
                "0 in w, 1 in w + 1", $sformatf("0x%08h, 0x%08h", old, value));
    csr_at(1, w + 200, 1, CRW_CSR_ECCCTL, CTL_INIT, value, error);
    init_end(w);
    h[0].wait_quiet();
    h[1].wait_quiet();
    stop = 1;
    env.axi.wait_idle();

    for (int k = 0; k < 2; k++) begin
      foreach (all[k][i]) begin
        crw_op o = all[k][i];
        if (!o.issued && !o.done) continue;
        if (o.t_rsp == 0 || o.killed) continue;
        if ((crw_reads_mem(o.op)) && o.rsp_fault !== 1'b1) begin
          crw_log::checks++;
          if (o.t_rsp >= w + 3 && o.t_rsp <= w + INIT_ROWS + 2)
            crw_log::fail("access granted during the initialization", k, o.tag, o.name(), o.addr,
                          $sformatf("no response in %0d to %0d", w + 3, w + INIT_ROWS + 2),
                          $sformatf("response in %0d", o.t_rsp));
          if (o.t_issue <= w + INIT_ROWS && o.t_rsp > w + INIT_ROWS + 2) waited++;
        end
      end
    end
    foreach (bursts[i]) begin
      crw_axi_burst b = bursts[i];
      longint       at;
      if (!b.is_write || !b.done || b.aborted) continue;
      at = b.done_cycle + (crw_log::now - dma.master.cycle);
      crw_log::checks++;
      if (at >= w + 2 && at <= w + INIT_ROWS + 1)
        crw_log::fail("DMA write granted during the initialization", CRW_DMA, b.id, "axi-write", b.addr,
                      $sformatf("no B in %0d to %0d", w + 2, w + INIT_ROWS + 1), $sformatf("B in %0d", at));
      if (at > w + INIT_ROWS + 1 && b.addr_cycle + (crw_log::now - dma.master.cycle) <= w + INIT_ROWS) b_after++;
    end
    if (waited > 0) count_case("hart access waiting through the initialization");
    if (b_after > 0) count_case("DMA write waiting through the initialization");
    crw_log::note($sformatf("%0d hart reads and %0d DMA writes waited through the initialization", waited, b_after));
    expect_cases('{"hart access waiting through the initialization", "DMA write waiting through the initialization"});
    env.axi.bready_pct = 100;
    env.axi.rready_pct = 100;
  endtask
endclass

// ---------------------------------------------------------------- injection through eccinj
// Each hart arms its own eccinj and makes one write. The flip must land in
// that write's codeword, exactly the bits asked for, and eccinj must show ARM
// up to the write grant G and DONE from G + 1, read in every cycle on the
// hart's own port. A partial write over a UE (poisoned) and an AMO over a UE
// take no injection, and the next write does. Writes of the other hart and
// of the DMA port never take it. A write of eccinj in the cycle of the
// injected write is applied after the injection.
class crw_test_ecc_inject extends crw_test_ecc;
  localparam int V_SINGLE     = 0;
  localparam int V_DOUBLE     = 1;
  localparam int V_SAME_BIT   = 2;
  localparam int V_HIGH_BIT   = 3;
  localparam int V_PARTIAL    = 4;
  localparam int V_AMO        = 5;
  localparam int V_SC         = 6;
  localparam int V_AFTER_POISON = 7;
  localparam int V_AFTER_AMO_UE = 8;
  localparam int V_TWO_WORDS  = 9;
  localparam int V_OTHERS     = 10;
  localparam int VARIANTS     = 11;

  string variant_name[VARIANTS] = '{"single bit", "two bits", "same bit twice", "bit number over 38",
                                    "partial store", "AMO", "SC", "after a poisoned write",
                                    "after an AMO over a UE", "store over two words", "other agents' writes"};

  function new(crw_env env);
    super.new(env);
  endfunction

  function bit [31:0] area_word(int n, int bank);
    return ECC_AREA + 32'h1000 + 32'h20 * n + 4 * bank;
  endfunction

  task automatic round(int n, int variant);
    int           hart  = n % 2;
    int           other = 1 - hart;
    int           bank  = (variant == V_TWO_WORDS) ? 2 * ((n / 2) % 4) : (n + variant) % BANKS;
    bit [31:0]    w     = area_word(n, bank);
    bit [31:0]    v     = known[w];
    string        what  = $sformatf("injection %s by hart %0d, round %0d", variant_name[variant], hart, n);
    int           a     = $urandom_range(0, 38);
    int           b     = $urandom_range(0, 38);
    bit           dbl   = 0;
    bit [31:0]    arm;
    bit [38:0]    m;
    bit [31:0]    value;
    bit [31:0]    final_value;
    crw_csr_trace tr    = new();
    longint       g     = -1;
    crw_op        wr;
    crw_op        fe    = fence(4'b0001, 4'b0001);
    bit [31:0]    p     = area_word(n, (bank + 4) % BANKS);
    bit [38:0]    pcw;

    case (variant)
      V_DOUBLE: begin
        dbl = 1;
        while (b == a) b = $urandom_range(0, 38);
      end
      V_SAME_BIT: begin
        dbl = 1;
        b   = a;
      end
      V_HIGH_BIT: begin
        a   = $urandom_range(39, 63);
        dbl = $urandom_range(0, 1);
        b   = $urandom_range(39, 63);
      end
      default: dbl = (n / 2) % 3 == 2;
    endcase
    if (dbl && b == a && variant != V_SAME_BIT) b = (a + 1) % 39;
    m   = dbl ? flip_mask(a, b) : flip_mask(a);
    arm = INJ_ARM | 32'(a) | (32'(b) << 8) | (dbl ? INJ_DOUBLE : 0);

    // UE word for the variants that must skip a write
    if (variant == V_AFTER_POISON || variant == V_AFTER_AMO_UE) begin
      int x = $urandom_range(0, 38);
      int y;
      do y = $urandom_range(0, 38); while (y == x);
      plant(p, x, y, pcw);
    end

    csr_wr(hart, CRW_CSR_ECCINJ, arm);
    csr_expect(hart, CRW_CSR_ECCINJ, 32'hffff_ffff, (arm & INJ_RW) | INJ_ARM, {what, ": eccinj after arming"});
    csr_expect(other, CRW_CSR_ECCINJ, INJ_ARM, 0, {what, ": other hart's eccinj"});
    fork
      poll(hart, CRW_CSR_ECCINJ, tr);
    join_none
    step_to(crw_log::now + 2);

    // writes that must not take the injection
    if (variant == V_AFTER_POISON) begin
      crw_op sp = st(CRW_OP_SB, p + 1, model.fresh_value(p + 1, 1));
      h[hart].push(sp);
      drain(hart);
      expect_poison({what, ": poisoned write"}, p, 4'b0010, {16'h0, sp.sdata[7:0], 8'h0});
    end
    if (variant == V_AFTER_AMO_UE) begin
      crw_op am = atomic_op(CRW_OP_AMOADD, p, 1);
      h[hart].exec(am);
      check_fault({what, ": AMO over a UE"}, am, 1, CRW_CAUSE_ST_ACC);
      expect_cw({what, ": word of the AMO over a UE"}, p, pcw);
    end
    if (variant == V_OTHERS) begin
      crw_axi_burst bb[$];
      bit [31:0]    touched[$];
      for (int i = 0; i < 6; i++) begin
        bit [31:0]    x  = area_word(n, (bank + 1 + i) % BANKS);
        crw_axi_burst db;
        bit [63:0]    data;
        h[other].push(st((i % 2) ? CRW_OP_SW : CRW_OP_SH, x, model.fresh_value(x, 4)));
        dma_beat(area_word(n + 64, (bank + i) % BANKS), 8'hff >> (i % 4), db, data);
        touched.push_back(x);
        touched.push_back({area_word(n + 64, (bank + i) % BANKS)});
        touched.push_back({area_word(n + 64, (bank + i) % BANKS) ^ 32'h4});
      end
      drain(other);
      env.axi.wait_idle();
      foreach (touched[i]) begin
        bit [38:0] cw = cw_read(touched[i]);
        crw_log::checks++;
        if (crw_ecc_code::syndrome(cw) != 0)
          crw_log::fail({what, ": another agent's write took the injection"}, -1, 0, "ram", touched[i],
                        "clean codeword", $sformatf("syndrome 0x%02h", crw_ecc_code::syndrome(cw)));
      end
    end

    // the write that takes it
    case (variant)
      V_PARTIAL: begin
        bit [31:0] sa = w + $urandom_range(0, 3);
        bit [3:0]  sm;
        bit [31:0] lanes;
        wr = st(CRW_OP_SB, sa, model.fresh_value(sa, 1));
        h[hart].push(wr);
        h[hart].push(fe);
        h[hart].wait_quiet();
        g = fe.t_issue - 1;
        store_lanes(CRW_OP_SB, sa, wr.sdata, sm, lanes);
        final_value = merge(v, sm, lanes);
      end
      V_AMO: begin
        wr = atomic_op(CRW_OP_AMOXOR, w, $urandom());
        h[hart].exec(wr);
        g = wr.t_rsp - 2;
        check_value({what, ": AMO old value"}, hart, wr, v, wr.rdata);
        final_value = v ^ wr.sdata;
      end
      V_SC: begin
        crw_op lr = atomic_op(CRW_OP_LR, w);
        h[hart].exec(lr);
        wr = atomic_op(CRW_OP_SC, w, model.fresh_value(w, 4));
        h[hart].exec(wr);
        g = wr.t_rsp - 2;
        check_value({what, ": SC"}, hart, wr, 0, wr.rdata);
        final_value = wr.sdata;
      end
      V_TWO_WORDS: begin
        bit [31:0] w2 = w + 4;
        wr = st(CRW_OP_SW, w + 2, model.fresh_value(w + 2, 4));
        h[hart].push(wr);
        h[hart].push(fe);
        h[hart].wait_quiet();
        g = fe.t_issue - 1;
        final_value = {wr.sdata[15:0], v[15:0]};
        known[w2] = {known[w2][31:16], wr.sdata[31:16]};
        expect_clean({what, ": odd word of the store"}, w2, known[w2]);
      end
      default: begin
        wr = st(CRW_OP_SW, w, model.fresh_value(w, 4));
        h[hart].push(wr);
        h[hart].push(fe);
        h[hart].wait_quiet();
        g = fe.t_issue - 1;
        final_value = wr.sdata;
      end
    endcase
    env.cycles(3);
    stop_poll(tr);
    known[w] = final_value;

    // ARM up to the grant, DONE from the next cycle
    crw_log::checks++;
    if (!tr.has(g) || !tr.has(g + 1) || (tr.value[g] & (INJ_ARM | INJ_DONE)) !== INJ_ARM ||
        (tr.value[g + 1] & (INJ_ARM | INJ_DONE)) !== INJ_DONE || (tr.value[g + 1] & INJ_RW) !== (arm & INJ_RW))
      crw_log::fail({what, ": eccinj around the write grant"}, hart, 0, "csrr", w,
                    $sformatf("ARM in %0d, DONE in %0d", g, g + 1),
                    $sformatf("0x%08h in %0d, 0x%08h in %0d", tr.has(g) ? tr.value[g] : 32'hx, g,
                              tr.has(g + 1) ? tr.value[g + 1] : 32'hx, g + 1));
    else count_case("DONE from the cycle after the write grant");
    expect_cw({what, ": written codeword"}, w, crw_ecc_code::encode(final_value) ^ m);

    // the flipped word read back
    begin
      crw_op     o = ld(CRW_OP_LW, w);
      bit [6:0]  s = crw_ecc_code::mask_syndrome(m);
      h[other].exec(o);
      if (crw_ecc_code::kind(s) == CRW_ECC_UE) begin
        check_fault({what, ": load of the flipped word"}, o, 1, CRW_CAUSE_LD_ACC);
        count_case("injected UE read");
      end else begin
        check_value({what, ": load of the flipped word"}, other, o, final_value, o.rdata);
        if (s != 0) count_case("injected CE read");
      end
    end
    csr_wr(hart, CRW_CSR_ECCINJ, 0);
    csr_expect(hart, CRW_CSR_ECCINJ, 32'hffff_ffff, 0, {what, ": eccinj after the write of 0"});
    repair(w);
    if (variant == V_AFTER_POISON || variant == V_AFTER_AMO_UE) repair(p);
    count_case(variant_name[variant]);
    crw_log::note($sformatf("%s: bits %0d and %0d (double %0d), written in %0d", what, a, b, dbl, g));
  endtask

  // A write of eccinj by the hart in cycle c against the write grant G of
  // its armed store: before G it disarms, in G and later it comes after the
  // injection, so the flip lands and the write leaves ARM and DONE clear.
  task automatic same_cycle_round(int n, int offset);
    int        hart = n % 2;
    int        bank = n % BANKS;
    bit [31:0] w    = area_word(n + 40, bank);
    int        a    = $urandom_range(0, 38);
    bit [31:0] arm  = INJ_ARM | 32'(a);
    crw_op     s    = st(CRW_OP_SW, w, model.fresh_value(w, 4));
    crw_op     fe   = fence(4'b0001, 4'b0001);
    bit [31:0] old;
    bit        error;
    longint    x;
    longint    c;
    longint    g;
    string     what;
    csr_wr(hart, CRW_CSR_ECCINJ, arm);
    step_to(crw_log::now + 1);
    x = crw_log::now;
    h[hart].push(s);
    h[hart].push(fe);
    c = x + 3 + offset;
    csr_at(hart, c, 1, CRW_CSR_ECCINJ, 0, old, error);
    h[hart].wait_quiet();
    g = fe.t_issue - 1;
    what = $sformatf("eccinj written in G %s by hart %0d", (c >= g) ? $sformatf("+ %0d", c - g) : $sformatf("- %0d", g - c), hart);
    expect_true((old & (INJ_ARM | INJ_DONE)) === ((c > g) ? INJ_DONE : INJ_ARM), {what, ": value returned"}, hart, w,
                (c > g) ? "DONE" : "ARM", $sformatf("0x%08h", old));
    expect_cw({what, ": written codeword"}, w, crw_ecc_code::encode(s.sdata) ^ ((c >= g) ? flip_mask(a) : 39'h0));
    csr_expect(hart, CRW_CSR_ECCINJ, 32'hffff_ffff, 0, {what, ": eccinj after the write"});
    known[w] = s.sdata;
    repair(w);
    if (c == g) count_case("eccinj written in the cycle of the injected write");
    if (c == g - 1) count_case("eccinj written in the cycle before the write");
    crw_log::note(what);
  endtask

  virtual task body();
    int rounds = 3 * VARIANTS;
    settle(ECC_AREA + 32'h1000, 8 * (rounds + 72));
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    for (int n = 0; n < rounds; n++) round(n, n % VARIANTS);
    for (int n = 0; n < 20; n++) same_cycle_round(n, n % 5);
    begin
      string names[$];
      foreach (variant_name[i]) names.push_back(variant_name[i]);
      names.push_back("eccinj written in the cycle of the injected write");
      names.push_back("eccinj written in the cycle before the write");
      names.push_back("DONE from the cycle after the write grant");
      names.push_back("injected UE read");
      names.push_back("injected CE read");
      expect_cases(names);
    end
  endtask
endclass

// ---------------------------------------------------------------- both harts inject at once (S-4)
// Both harts write eccinj in one cycle while the DMA port streams whole and
// partial writes into the same banks. Each hart's flip must land in its own
// next write only, and every DMA write must stay a clean codeword.
class crw_test_ecc_s4_inject_both extends crw_test_ecc;
  localparam int ROUNDS = 16;

  bit        stop;
  bit [31:0] dma_words[$];

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic dma_stream(int bank0, int bank1, int n);
    int k = 0;
    while (!stop) begin
      if (dma.pending() < 4) begin
        crw_axi_burst b;
        bit [63:0]    data;
        int           bank = (k % 2) ? bank1 : bank0;
        bit [31:0]    x    = ECC_AREA + 32'h3000 + 32'h20 * ((n * 8 + k) % 96) + 4 * bank;
        bit [7:0]     m    = (k % 3 == 0) ? 8'hff : 8'($urandom_range(1, 254));
        dma_beat(x, m, b, data);
        if (m[3:0] != 0) dma_words.push_back({x[31:3], 3'b000});
        if (m[7:4] != 0) dma_words.push_back({x[31:3], 3'b100});
        k++;
      end
      @(h[0].vif.cb);
    end
  endtask

  task automatic round(int n);
    int        bank[2];
    bit [31:0] w[2];
    bit [31:0] arm[2];
    bit [38:0] m[2];
    bit [31:0] old[2];
    bit        error[2];
    crw_op     s[2];
    crw_op     fe[2];
    longint    c;

    bank[0] = $urandom_range(0, 7);
    bank[1] = (n % 3 == 0) ? bank[0] : $urandom_range(0, 7);
    for (int k = 0; k < 2; k++) begin
      int a = $urandom_range(0, 38);
      int b;
      bit dbl = $urandom_range(0, 1);
      do b = $urandom_range(0, 38); while (b == a);
      w[k]   = ECC_AREA + 32'h2000 + 32'h40 * n + 32'h20 * k + 4 * bank[k];
      m[k]   = dbl ? flip_mask(a, b) : flip_mask(a);
      arm[k] = INJ_ARM | 32'(a) | (32'(b) << 8) | (dbl ? INJ_DOUBLE : 0);
    end
    stop = 0;
    dma_words.delete();
    fork
      dma_stream(bank[0], bank[1], n);
    join_none

    // both arm in one cycle
    step_to(crw_log::now + 1);
    c = crw_log::now + 3;
    fork
      csr_at(0, c, 1, CRW_CSR_ECCINJ, arm[0], old[0], error[0]);
      csr_at(1, c, 1, CRW_CSR_ECCINJ, arm[1], old[1], error[1]);
    join
    for (int k = 0; k < 2; k++) begin
      expect_true(!error[k] && old[k] === 0, "eccinj write answered with the value before the cycle", k, w[k],
                  "0x00000000", $sformatf("0x%08h error %0d", old[k], error[k]));
      csr_expect(k, CRW_CSR_ECCINJ, 32'hffff_ffff, (arm[k] & INJ_RW) | INJ_ARM, "eccinj of each hart after arming together");
    end
    env.cycles($urandom_range(4, 30));

    // each hart's own write
    for (int k = 0; k < 2; k++) begin
      s[k]  = st(CRW_OP_SW, w[k], model.fresh_value(w[k], 4));
      fe[k] = fence(4'b0001, 4'b0001);
      h[k].push(s[k]);
      h[k].push(fe[k]);
    end
    h[0].wait_quiet();
    h[1].wait_quiet();
    env.cycles($urandom_range(2, 10));
    stop = 1;
    env.axi.wait_idle();

    for (int k = 0; k < 2; k++) begin
      expect_cw($sformatf("round %0d: hart %0d write with its own injection", n, k), w[k],
                crw_ecc_code::encode(s[k].sdata) ^ m[k]);
      csr_expect(k, CRW_CSR_ECCINJ, 32'hffff_ffff, (arm[k] & INJ_RW) | INJ_DONE, "eccinj after the own write");
      known[w[k]] = s[k].sdata;
    end
    foreach (dma_words[i]) begin
      bit [38:0] cw = cw_read(dma_words[i]);
      crw_log::checks++;
      if (crw_ecc_code::syndrome(cw) != 0)
        crw_log::fail($sformatf("round %0d: DMA write took an injection", n), CRW_DMA, 0, "ram", dma_words[i],
                      "clean codeword", $sformatf("syndrome 0x%02h", crw_ecc_code::syndrome(cw)));
    end
    if (dma_words.size() > 0) count_case("DMA writes between arming and the harts' writes");

    // disarm in one cycle too, then repair
    step_to(crw_log::now + 1);
    c = crw_log::now + 3;
    fork
      csr_at(0, c, 1, CRW_CSR_ECCINJ, 0, old[0], error[0]);
      csr_at(1, c, 1, CRW_CSR_ECCINJ, 0, old[1], error[1]);
    join
    repair(w[0]);
    repair(w[1]);
    count_case("both harts armed in one cycle");
    crw_log::note($sformatf("round %0d: hart 0 mask 0x%010h at 0x%08h, hart 1 mask 0x%010h at 0x%08h, %0d DMA words",
                            n, m[0], w[0], m[1], w[1], dma_words.size()));
  endtask

  virtual task body();
    settle(ECC_AREA + 32'h2000, 16 * ROUNDS);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    for (int n = 0; n < ROUNDS; n++) round(n);
    expect_cases('{"both harts armed in one cycle", "DMA writes between arming and the harts' writes"});
  endtask
endclass

// ---------------------------------------------------------------- both harts write one register
// Both harts write the same ECC register in one cycle. Each response holds
// the value before that cycle, and the register ends as hart 1's write
// applied after hart 0's (each hart's own value for eccinj). Numbers 0x7C6
// to 0x7CF answer with an error. A counter write or a record clear in the
// cycle in which an error is counted comes first, so the error survives it.
class crw_test_ecc_csr_same_cycle extends crw_test_ecc;
  localparam int ROUNDS = 4;

  bit [11:0] regs[6] = '{CRW_CSR_ECCCTL, CRW_CSR_ECCSCRUB, CRW_CSR_ECCREC, CRW_CSR_ECCADDR, CRW_CSR_ECCCNT,
                         CRW_CSR_ECCINJ};
  int        sweep_hit[2][int];

  function new(crw_env env);
    super.new(env);
  endfunction

  // A CE recorded by a load of hart 1, so the record and counters are set
  task automatic make_error(bit [31:0] addr);
    bit [38:0] cw;
    crw_op     o = ld(CRW_OP_LW, addr);
    plant(addr, $urandom_range(0, 38), -1, cw);
    h[1].exec(o);
    quiet_cycles(6);
  endtask

  task automatic both_write(bit [11:0] r, bit [31:0] v0, bit [31:0] v1, output bit [31:0] old0,
                            output bit [31:0] old1, output bit err0, output bit err1);
    longint c;
    step_to(crw_log::now + 1);
    c = crw_log::now + 2;
    fork
      csr_at(0, c, 1, r, v0, old0, err0);
      csr_at(1, c, 1, r, v1, old1, err1);
    join
  endtask

  task automatic reg_round(int n, bit [11:0] r);
    bit [31:0] prior[2];
    bit [31:0] after[2];
    bit [31:0] v[2];
    bit [31:0] old[2];
    bit        err[2];
    bit [31:0] expected[2];
    string     what = $sformatf("round %0d, CSR 0x%03h", n, r);

    if (r == CRW_CSR_ECCREC || r == CRW_CSR_ECCADDR) make_error(ECC_AREA + 32'h20 * (n + 8 * r[2:0]) + 4 * (n % 8));
    for (int k = 0; k < 2; k++) csr_rd(k, r, prior[k]);
    for (int k = 0; k < 2; k++) v[k] = $urandom();
    case (r)
      CRW_CSR_ECCCTL: begin
        // INIT stays 0, and scrubbing ends off
        v[0][31] = 1'b0;
        v[1][31] = 1'b0;
        v[1][0]  = 1'b0;
      end
      CRW_CSR_ECCREC: begin
        v[0][0] = n[0];
        v[1][0] = n[1];
      end
      default: ;
    endcase
    both_write(r, v[0], v[1], old[0], old[1], err[0], err[1]);
    for (int k = 0; k < 2; k++) begin
      expect_true(!err[k], {what, ": write answered with an error"}, k, {20'd0, r}, "no error", "error");
      expect_true(old[k] === prior[k], {what, ": response holds the value before the cycle"}, k, {20'd0, r},
                  $sformatf("0x%08h", prior[k]), $sformatf("0x%08h", old[k]));
    end
    case (r)
      CRW_CSR_ECCCTL:   expected = '{v[1] & 32'h7, v[1] & 32'h7};
      CRW_CSR_ECCSCRUB: expected = '{{prior[0][31:16], v[1][15:0]}, {prior[0][31:16], v[1][15:0]}};
      CRW_CSR_ECCREC:   expected = (v[0][0] || v[1][0]) ? '{32'h0, 32'h0} : '{prior[0], prior[1]};
      CRW_CSR_ECCADDR:  expected = '{prior[0], prior[1]};
      CRW_CSR_ECCCNT:   expected = '{v[1], v[1]};
      default:          expected = '{(v[0] & INJ_RW) | (v[0] & INJ_ARM), (v[1] & INJ_RW) | (v[1] & INJ_ARM)};
    endcase
    for (int k = 0; k < 2; k++) begin
      csr_rd(k, r, after[k]);
      expect_true(after[k] === expected[k], {what, ": register after both writes"}, k, {20'd0, r},
                  $sformatf("0x%08h", expected[k]), $sformatf("0x%08h", after[k]));
    end
    if (r == CRW_CSR_ECCREC && (v[0][0] || v[1][0])) csr_expect(0, CRW_CSR_ECCADDR, 32'hffff_ffff, 0, {what, ": eccaddr cleared with the record"});
    if (r == CRW_CSR_ECCINJ) both_write(r, 0, 0, old[0], old[1], err[0], err[1]);
    count_case($sformatf("CSR 0x%03h written by both harts", r));
  endtask

  // A write of ecccnt or a clear of eccrec in cycle c against a CE found by
  // a load granted in t. The error is counted and recorded with the state
  // at the end of t + 2, after a write in that cycle.
  task automatic sweep_round(int n, bit on_rec, int offset);
    bit [31:0] q = ECC_AREA + 32'h800 + 32'h20 * n + 4 * ((n + 2) % 8);
    bit [31:0] p = ECC_AREA + 32'h800 + 32'h20 * n + 4 * ((n + 5) % 8);
    bit [38:0] cw;
    crw_op     o = ld(CRW_OP_LW, p);
    longint    x;
    longint    c;
    longint    t;
    bit [31:0] old;
    bit        err;
    bit [31:0] prior;
    bit [31:0] x_value = {16'h0, 16'($urandom_range(100, 60000))};
    bit [31:0] seen;
    bit [31:0] exp_old;
    bit [31:0] exp_after;
    bit [6:0]  syn;
    string     what;

    // an older record of word q when the record is swept
    csr_wr(0, CRW_CSR_ECCREC, REC_VALID);
    if (on_rec) make_error(q);
    csr_rd(0, on_rec ? CRW_CSR_ECCREC : CRW_CSR_ECCCNT, prior);
    plant(p, $urandom_range(0, 38), -1, cw);
    syn = crw_ecc_code::syndrome(cw);
    step_to(crw_log::now + 1);
    x = crw_log::now;
    h[1].push(o);
    c = x + 3 + offset;
    csr_at(0, c, 1, on_rec ? CRW_CSR_ECCREC : CRW_CSR_ECCCNT, on_rec ? REC_VALID : x_value, old, err);
    h[1].wait_done(o);
    quiet_cycles(4);
    t = o.t_rsp - 2;
    what = $sformatf("%s written in t %s", on_rec ? "eccrec clear" : "ecccnt", offset_text(c - t));
    if (on_rec) begin
      exp_old   = (c >= t + 3) ? (prior | REC_OVF) : prior;
      exp_after = (c <= t + 2) ? rec_of(0, 0, 1, syn) : 32'h0;
    end else begin
      exp_old   = prior + ((c >= t + 3) ? 1 : 0);
      exp_after = x_value + ((c <= t + 2) ? 1 : 0);
    end
    expect_true(!err && (old & (on_rec ? REC_MASK : 32'hffff_ffff)) === exp_old, {what, ": value returned"}, 0, p,
                on_rec ? rec_text(exp_old) : $sformatf("0x%08h", exp_old),
                on_rec ? rec_text(old & REC_MASK) : $sformatf("0x%08h", old));
    csr_rd(0, on_rec ? CRW_CSR_ECCREC : CRW_CSR_ECCCNT, seen);
    expect_true((seen & (on_rec ? REC_MASK : 32'hffff_ffff)) === exp_after, {what, ": value after"}, 0, p,
                on_rec ? rec_text(exp_after) : $sformatf("0x%08h", exp_after),
                on_rec ? rec_text(seen & REC_MASK) : $sformatf("0x%08h", seen));
    if (c - t == 2) count_case(on_rec ? "record clear in the cycle an error is found" : "counter write in the cycle an error is counted");
    if (c - t == 3) count_case(on_rec ? "record clear in the cycle after" : "counter write in the cycle after");
    crw_log::note($sformatf("%s: returned 0x%08h, then 0x%08h", what, old, seen));
  endtask

  function string offset_text(longint d);
    return $sformatf("%s %0d", (d < 0) ? "-" : "+", (d < 0) ? -d : d);
  endfunction

  virtual task body();
    settle(ECC_AREA, 8 * 64);
    settle(ECC_AREA + 32'h800, 8 * 32);
    h[1].gap_pct = 0;
    for (int n = 0; n < ROUNDS; n++) foreach (regs[i]) reg_round(n, regs[i]);

    // numbers without a register
    for (int r = 12'h7c6; r <= 12'h7cf; r++) begin
      bit [31:0] old[2];
      bit        err[2];
      both_write(12'(r), $urandom(), $urandom(), old[0], old[1], err[0], err[1]);
      for (int k = 0; k < 2; k++)
        expect_true(err[k] === 1'b1, $sformatf("CSR 0x%03h answered without error", r), k, r, "error", "no error");
      count_case("unimplemented numbers answer with error");
    end

    for (int n = 0; n < 16; n++) sweep_round(n, n % 2, (n / 2) % 4 - 2);
    begin
      string names[$];
      foreach (regs[i]) names.push_back($sformatf("CSR 0x%03h written by both harts", regs[i]));
      names.push_back("unimplemented numbers answer with error");
      names.push_back("record clear in the cycle an error is found");
      names.push_back("counter write in the cycle an error is counted");
      names.push_back("record clear in the cycle after");
      names.push_back("counter write in the cycle after");
      expect_cases(names);
    end
    csr_wr(0, CRW_CSR_ECCCTL, 0);
  endtask
endclass

// ---------------------------------------------------------------- write-back against later writes
// Shared by the S-1 tests and ecc_writeback_hit. A CE in word F is found by
// a load of hart 1 granted in t, so the write-back register is loaded in
// t + 1 and writes in the first later cycle in which F's bank grants
// nothing. Hart 1 can keep the bank busy with loads of other rows, so the
// write-back stays pending. A write to F granted in t + 1 or later must
// cancel it, so F must end with the write's value.
class crw_test_ecc_writeback extends crw_test_ecc;
  localparam int W_STORE      = 0;
  localparam int W_PARTIAL    = 1;
  localparam int W_AMO        = 2;
  localparam int W_SC         = 3;
  localparam int W_DMA        = 4;
  localparam int W_DMA_PART   = 5;
  localparam int WRITERS      = 6;

  string writer_name[WRITERS] = '{"whole store", "partial store", "AMO", "SC", "DMA whole beat", "DMA partial beat"};

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 400000;
  endfunction

  function bit [31:0] hot_row(int n, int bank, int k);
    return ECC_AREA + 32'h4000 + 32'h20 * ((n * 16 + k) % 480) + 4 * bank;
  endfunction

  // Hart 1 loads of other rows of the bank, one offered in every cycle
  function void hammer(int n, int bank, int count, ref crw_op q[$]);
    for (int k = 1; k <= count; k++) begin
      crw_op o = ld(CRW_OP_LW, hot_row(n, bank, k));
      q.push_back(o);
      h[1].push(o);
    end
  endfunction

  // 1 when some load of q requests the bank in every cycle of [from, to]
  function bit covered(crw_op q[$], longint from, longint to);
    for (longint c = from; c <= to; c++) begin
      bit hit = 0;
      foreach (q[i]) if (q[i].t_issue <= c && q[i].t_rsp - 2 >= c) hit = 1;
      if (!hit) return 0;
    end
    return 1;
  endfunction

  // F everywhere: both harts, DMA and the stored codeword
  task automatic check_final(string what, bit [31:0] f, bit [31:0] value);
    env.cycles(8);
    expect_clean({what, ": stored word"}, f, value);
    check_word_everywhere({what, ": word read back"}, f, value);
    known[f] = value;
  endtask

  // Starts a write of F by the writer kind. Returns the ops to wait on.
  task automatic start_write(int kind, bit [31:0] f, output crw_op wr, output crw_op fe, output crw_axi_burst b,
                             output bit [31:0] value, input bit [31:0] old);
    bit [63:0] data;
    wr    = null;
    fe    = null;
    b     = null;
    value = old;
    case (kind)
      W_STORE, W_PARTIAL: begin
        bit [4:0]  op = (kind == W_STORE) ? CRW_OP_SW : CRW_OP_SH;
        bit [31:0] a  = (kind == W_STORE) ? f : f + 2 * $urandom_range(0, 1);
        bit [3:0]  m;
        bit [31:0] lanes;
        wr = st(op, a, model.fresh_value(a, crw_size(op)));
        fe = fence(4'b0001, 4'b0001);
        h[0].push(wr);
        h[0].push(fe);
        store_lanes(op, a, wr.sdata, m, lanes);
        value = merge(old, m, lanes);
      end
      W_AMO: begin
        wr = atomic_op(CRW_OP_AMOADD, f, $urandom_range(1, 1000));
        h[0].push(wr);
        value = old + wr.sdata;
      end
      W_SC: begin
        wr = atomic_op(CRW_OP_SC, f, model.fresh_value(f, 4));
        h[0].push(wr);
        value = wr.sdata;
      end
      default: begin
        bit [3:0] m = (kind == W_DMA) ? 4'hf : 4'($urandom_range(1, 14));
        dma_beat(f, f[2] ? {m, 4'h0} : {4'h0, m}, b, data);
        value = merge(old, m, data[32*f[2] +: 32]);
      end
    endcase
  endtask

  task automatic write_grant(int kind, crw_op wr, crw_op fe, crw_axi_burst b, output longint g);
    longint at;
    case (kind)
      W_STORE, W_PARTIAL: begin
        h[0].wait_done(fe);
        g = fe.t_issue - 1;
      end
      W_AMO, W_SC: begin
        h[0].wait_done(wr);
        g = wr.t_rsp - 2;
      end
      default: begin
        wait_burst_edge(b, at);
        g = at - 1;
      end
    endcase
  endtask

  // One round: hart 1 reads F (CE) and optionally hammers the bank, and the
  // writer starts lead cycles after hart 1's load was pushed
  task automatic round(int n, int kind, int lead, bit busy, output longint t, output longint g, output bit pending);
    int           bank = n % BANKS;
    bit [31:0]    f    = ECC_AREA + 32'h3000 + 32'h20 * (n % 120) + 4 * bank;
    bit [31:0]    v    = known[f];
    bit [38:0]    cw;
    crw_op        rd   = ld(CRW_OP_LW, f);
    crw_op        q[$];
    crw_op        wr;
    crw_op        fe;
    crw_axi_burst b;
    bit [31:0]    value;
    string        what;
    crw_op        lr;

    if (kind == W_SC) begin
      lr = atomic_op(CRW_OP_LR, f);
      h[0].exec(lr);
    end
    plant(f, $urandom_range(0, 38), -1, cw);
    step_to(crw_log::now + 1);
    if (lead < 0) begin
      start_write(kind, f, wr, fe, b, value, v);
      step_to(crw_log::now - lead);
      h[1].push(rd);
      if (busy) hammer(n, bank, 14, q);
    end else begin
      h[1].push(rd);
      if (busy) hammer(n, bank, 14, q);
      if (lead > 0) step_to(crw_log::now + lead);
      start_write(kind, f, wr, fe, b, value, v);
    end
    write_grant(kind, wr, fe, b, g);
    h[1].wait_quiet();
    h[0].wait_quiet();
    env.axi.wait_idle();
    t = rd.t_rsp - 2;
    pending = busy && g > t + 1 && covered(q, t + 1, g);

    // the load read the old word when it was granted before the write
    what = $sformatf("round %0d: %s granted in t %s after a CE read by a load%s", n, writer_name[kind],
                     (g >= t) ? $sformatf("+ %0d", g - t) : $sformatf("- %0d", t - g), busy ? " at a busy bank" : "");
    if (g > t) check_value({what, ": load of F"}, 1, rd, v, rd.rdata);
    if (kind == W_AMO) check_value({what, ": AMO old value"}, 0, wr, v, wr.rdata);
    if (kind == W_SC) check_value({what, ": SC"}, 0, wr, 0, wr.rdata);
    check_final(what, f, value);
    crw_log::note(what);
  endtask
endclass

// ---------------------------------------------------------------- S-1: AMO over a corrected word
// The AMO's fill (or a load just before it) finds a CE, so the write-back
// register holds the corrected old value while hart 1's loads keep the bank
// busy through the AMO's write grant. The write-back must never write that
// stale value over the AMO's result.
class crw_test_ecc_s1_amo_writeback extends crw_test_ecc_writeback;
  localparam int ROUNDS = 24;

  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    settle(ECC_AREA + 32'h3000, 8 * 120);
    settle(ECC_AREA + 32'h4000, 8 * 480);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    for (int n = 0; n < ROUNDS; n++) begin
      int           bank = n % BANKS;
      bit [31:0]    f    = ECC_AREA + 32'h3000 + 32'h20 * n + 4 * bank;
      bit [31:0]    v    = known[f];
      bit [38:0]    cw;
      crw_op        q[$];
      crw_op        first = ld(CRW_OP_LW, f);
      bit [4:0]     ops[9] = '{CRW_OP_AMOSWAP, CRW_OP_AMOADD, CRW_OP_AMOXOR, CRW_OP_AMOAND, CRW_OP_AMOOR,
                               CRW_OP_AMOMIN, CRW_OP_AMOMAX, CRW_OP_AMOMINU, CRW_OP_AMOMAXU};
      bit [4:0]     op    = ops[n % 9];
      crw_op        amo   = atomic_op(op, f, (op == CRW_OP_AMOSWAP) ? model.fresh_value(f, 4) : $urandom());
      bit           with_load = (n / 2) % 2;
      longint       from;
      longint       g;
      string        what;

      plant(f, $urandom_range(0, 38), -1, cw);
      step_to(crw_log::now + 1);
      hammer(n, bank, 16 + n % 5, q);
      if (with_load) h[0].push(first);
      step_to(crw_log::now + 1 + n % 3);
      h[0].push(amo);
      h[0].wait_quiet();
      h[1].wait_quiet();
      g    = amo.t_rsp - 2;
      from = with_load ? first.t_rsp - 1 : amo.t_issue;
      what = $sformatf("round %0d: %s over a CE%s", n, amo.name(), with_load ? " read by a load first" : "");
      check_value({what, ": old value"}, 0, amo, v, amo.rdata);
      if (with_load) check_value({what, ": load"}, 0, first, v, first.rdata);
      if (covered(q, from, g)) count_case(with_load ? "bank busy from the load's CE to the AMO write"
                                                    : "bank busy from the AMO's acceptance to its write");
      check_final(what, f, crw_amo_apply(op, v, amo.sdata));
      crw_log::note($sformatf("%s: write granted in %0d, bank busy from %0d: %0d", what, g, from, covered(q, from, g)));
    end
    expect_cases('{"bank busy from the load's CE to the AMO write", "bank busy from the AMO's acceptance to its write"});
  endtask
endclass

// ---------------------------------------------------------------- S-1: store in the loading cycle
// Hart 1 finds a CE in flag F in t, and a store of hart 0 (whole or
// partial) or a DMA write to F is granted in t + 1, the write-back
// register's loading cycle. The write must not be lost: hart 1's polling
// must see it.
class crw_test_ecc_s1_store_loading extends crw_test_ecc_writeback;
  localparam int ROUNDS = 72;

  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    int writers[3] = '{W_STORE, W_PARTIAL, W_DMA};
    settle(ECC_AREA + 32'h3000, 8 * 120);
    settle(ECC_AREA + 32'h4000, 8 * 480);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    for (int n = 0; n < ROUNDS; n++) begin
      int     kind = writers[n % 3];
      int     lead = (kind == W_DMA) ? -((n / 3) % 8) : -((n / 3) % 8) - 2;
      longint t;
      longint g;
      bit     pending;
      round(n, kind, lead, (n / 24) % 2, t, g, pending);
      if (g == t + 1) count_case({writer_name[kind], " granted in the loading cycle"});

      // the poller sees the new value
      begin
        bit [31:0] f = ECC_AREA + 32'h3000 + 32'h20 * (n % 120) + 4 * (n % BANKS);
        crw_op     o = ld(CRW_OP_LW, f);
        h[1].exec(o);
        check_value($sformatf("round %0d: poll of F", n), 1, o, known[f], o.rdata);
      end
    end
    expect_cases('{"whole store granted in the loading cycle", "partial store granted in the loading cycle",
                   "DMA whole beat granted in the loading cycle"});
  endtask
endclass

// ---------------------------------------------------------------- S-1: write-back across an initialization
// A CE found by hart 0 leaves the write-back register loaded while hart 1's
// loads keep the bank busy until INIT is written. The initialization writes
// zero to F's row, and the write-back must not bring the old word back.
class crw_test_ecc_s1_init_pending extends crw_test_ecc_writeback;
  localparam int ROUNDS = 4;

  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    settle(ECC_AREA + 32'h3000, 8 * 8);
    settle(ECC_AREA + 32'h4000, 8 * 480);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
      h[k].hang_limit       = 3 * INIT_ROWS;
    end
    for (int n = 0; n < ROUNDS; n++) begin
      int        bank = (3 * n + 1) % BANKS;
      bit [31:0] f    = ECC_AREA + 32'h3000 + 32'h20 * n + 4 * bank;
      bit [38:0] cw;
      crw_op     q[$];
      crw_op     rd   = ld(CRW_OP_LW, f);
      crw_op     o;
      bit [31:0] value;
      bit        error;
      longint    x;
      longint    w;

      plant(f, $urandom_range(0, 38), -1, cw);
      step_to(crw_log::now + 1);
      hammer(n, bank, 24, q);
      step_to(crw_log::now + 2);
      x = crw_log::now;
      h[0].push(rd);
      w = x + 4 + n;
      csr_at(0, w, 1, CRW_CSR_ECCCTL, CTL_INIT, value, error);
      h[0].wait_quiet();
      h[1].wait_quiet();
      wait_edge(w + INIT_ROWS + 8);
      step_to(crw_log::now + 1);
      check_value($sformatf("round %0d: load finding the CE", n), 0, rd, known[f], rd.rdata);
      if (covered(q, rd.t_rsp - 1, w)) count_case("write-back pending as the initialization starts");
      env.cycles(16);
      expect_cw($sformatf("round %0d: word after the initialization", n), f, 39'h0);
      o = ld(CRW_OP_LW, f);
      h[1].exec(o);
      check_value($sformatf("round %0d: load after the initialization", n), 1, o, 0, o.rdata);
      crw_log::note($sformatf("round %0d: CE read in %0d, INIT written in %0d, bank busy through it: %0d", n,
                              rd.t_rsp - 2, w, covered(q, rd.t_rsp - 1, w)));
      settle(ECC_AREA + 32'h3000, 8 * 8);
    end
    expect_cases('{"write-back pending as the initialization starts"});
  endtask
endclass

// ---------------------------------------------------------------- write-back register hit
// Random writers and timing against a write-back loaded by a CE read: the
// write granted in the loading cycle, while the write-back is pending at a
// busy bank, or after it was done.
class crw_test_ecc_writeback_hit extends crw_test_ecc_writeback;
  localparam int ROUNDS = 96;

  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    settle(ECC_AREA + 32'h3000, 8 * 120);
    settle(ECC_AREA + 32'h4000, 8 * 480);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    for (int n = 0; n < ROUNDS; n++) begin
      int     kind = $urandom_range(0, WRITERS - 1);
      int     lead = int'($urandom_range(0, 12)) - 9;
      bit     busy = $urandom_range(0, 2) != 0;
      longint t;
      longint g;
      bit     pending;
      round(n, kind, lead, busy, t, g, pending);
      if (g == t + 1) count_case("write in the loading cycle");
      if (pending) count_case("write while the write-back is pending");
      if (g > t + 1 && !busy) count_case("write after the write-back");
    end
    expect_cases('{"write in the loading cycle", "write while the write-back is pending", "write after the write-back"});
  endtask
endclass

// ---------------------------------------------------------------- S-2: scrub reads next to AMOs and fills
// Scrubbing at the shortest interval reads a row of every bank in every
// cycle in which the bank grants nothing. An AMO's write grant or a fill
// grant at an otherwise idle bank is then followed by a scrub read, and no
// access may be lost or delayed: every write lands, an AMO committed in t
// answers in t + 5, a partial store committed in t is written in t + 3, and
// a load at a free bank still answers in C2.
class crw_test_ecc_s2 extends crw_test_ecc;
  localparam int ROUNDS = 64;

  bit after_amo;

  function new(crw_env env, bit after_amo);
    super.new(env);
    this.after_amo = after_amo;
  endfunction

  virtual task body();
    bit [31:0] value;
    longint    give_up;
    settle(ECC_AREA, 8 * ROUNDS);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    csr_wr(0, CRW_CSR_ECCSCRUB, 0);
    csr_wr(0, CRW_CSR_ECCCTL, CTL_SCRUB);
    for (int n = 0; n < ROUNDS; n++) begin
      int        hart = n % 2;
      int        bank = $urandom_range(0, 7);
      bit [31:0] w    = ECC_AREA + 32'h20 * n + 4 * bank;
      bit [31:0] v    = known[w];
      bit [31:0] final_value;
      bit [38:0] cw;
      crw_op     o;
      string     what;
      if (n % 3 == 2) plant(w, $urandom_range(0, 38), -1, cw);
      if (after_amo) begin
        bit [4:0] ops[9] = '{CRW_OP_AMOSWAP, CRW_OP_AMOADD, CRW_OP_AMOXOR, CRW_OP_AMOAND, CRW_OP_AMOOR,
                             CRW_OP_AMOMIN, CRW_OP_AMOMAX, CRW_OP_AMOMINU, CRW_OP_AMOMAXU};
        bit [4:0] op = ops[n % 9];
        crw_op    a  = atomic_op(op, w, (op == CRW_OP_AMOSWAP) ? model.fresh_value(w, 4) : $urandom());
        crw_op    b  = atomic_op(CRW_OP_AMOADD, w, 1);
        h[hart].push(a);
        if (n % 4 == 0) h[hart].push(b);
        h[hart].wait_quiet();
        what = $sformatf("round %0d: %s at an idle bank with scrubbing", n, a.name());
        check_value({what, ": old value"}, hart, a, v, a.rdata);
        check_op({what, ": AMO committed in t not answered in t + 5"}, a, a.t_rsp == a.t_commit + 5,
                 $sformatf("cycle %0d", a.t_commit + 5), $sformatf("cycle %0d", a.t_rsp));
        final_value = crw_amo_apply(op, v, a.sdata);
        // a second AMO right behind, now that AMOs of one hart are not spaced
        if (n % 4 == 0) begin
          longint offer = (b.t_commit + 1 > a.t_rsp - 1) ? b.t_commit + 1 : a.t_rsp - 1;
          check_value({what, ": second AMO"}, hart, b, final_value, b.rdata);
          check_op({what, ": second AMO not answered four cycles after its first offer"}, b, b.t_rsp == offer + 4,
                   $sformatf("cycle %0d", offer + 4), $sformatf("cycle %0d", b.t_rsp));
          final_value = final_value + 1;
        end
        count_case("AMO write grant followed by idle cycles");
      end else if (n % 4 != 3) begin
        bit [4:0]  op = (n % 2) ? CRW_OP_SB : CRW_OP_SH;
        bit [31:0] a  = (op == CRW_OP_SB) ? w + $urandom_range(0, 3) : w + 2 * $urandom_range(0, 1);
        crw_op     s  = st(op, a, model.fresh_value(a, crw_size(op)));
        crw_op     fe = fence(4'b0001, 4'b0001);
        bit [3:0]  m;
        bit [31:0] lanes;
        h[hart].push(s);
        h[hart].push(fe);
        h[hart].wait_quiet();
        store_lanes(op, a, s.sdata, m, lanes);
        final_value = merge(v, m, lanes);
        what = $sformatf("round %0d: %s at an idle bank with scrubbing", n, s.name());
        // fill in t + 1, write in t + 3 after the commit in t, FENCE W in t + 4
        check_op({what, ": partial store committed in t not written in t + 3"}, s, fe.t_issue == s.t_commit + 4,
                 $sformatf("FENCE W accepted in %0d", s.t_commit + 4), $sformatf("in %0d", fe.t_issue));
        count_case("store fill followed by an idle cycle");
      end else begin
        crw_axi_burst b;
        bit [63:0]    data;
        longint       at;
        bit [3:0]     m = 4'($urandom_range(1, 14));
        dma_beat(w, w[2] ? {m, 4'h0} : {4'h0, m}, b, data);
        wait_burst_edge(b, at);
        final_value = merge(v, m, data[32*w[2] +: 32]);
        what = $sformatf("round %0d: DMA partial beat at an idle bank with scrubbing", n);
        count_case("DMA fill followed by an idle cycle");
      end
      env.cycles(4);
      expect_clean({what, ": stored word"}, w, final_value);
      o = ld(CRW_OP_LW, w);
      h[1 - hart].exec(o);
      check_value({what, ": load"}, 1 - hart, o, final_value, o.rdata);
      check_op({what, ": load at a free bank not answered in C2"}, o, o.t_rsp == o.t_issue + 2, "C2",
               $sformatf("C%0d", o.t_rsp - o.t_issue));
      known[w] = final_value;
    end

    // scrubbing was running throughout
    give_up = crw_log::now + 3 * 4096;
    do begin
      csr_rd(1, CRW_CSR_ECCSCRUB, value);
      if (value[31:16] == 0) env.cycles(256);
    end while (value[31:16] == 0 && crw_log::now < give_up);
    expect_true(value[31:16] > 0, "no scrub pass completed", 1, 0, "PASSES 1 or more", $sformatf("0x%08h", value));
    csr_wr(0, CRW_CSR_ECCCTL, 0);
    if (after_amo) expect_cases('{"AMO write grant followed by idle cycles"});
    else expect_cases('{"store fill followed by an idle cycle", "DMA fill followed by an idle cycle"});
  endtask
endclass

// ---------------------------------------------------------------- scrub pass under traffic
// CEs and UEs are planted through the backdoor in a region no agent touches,
// then scrubbing runs at the shortest interval under random traffic of both
// harts and the DMA port until two more passes have been counted. Every CE
// must then be corrected in the RAM, every UE left as planted, each CE
// counted once and each UE at least once per pass.
class crw_test_ecc_scrub_pass extends crw_test_ecc;
  localparam int CES = 24;
  localparam int UES = 8;

  bit stop;

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 300000;
  endfunction

  task automatic dma_traffic();
    while (!stop) begin
      if (dma.pending() < 4) dma.random_burst(CRW_TB_DMA, 1024, 0);
      env.cycles($urandom_range(0, 8));
    end
  endtask

  task automatic hart_traffic(int hart);
    while (!stop) begin
      if (h[hart].prog.size() < 8) begin
        int first = h[hart].prog.size();
        random_ops(hart, hart ? CRW_TB_PRIV1 : CRW_TB_PRIV0, 1024, 16, 35, 3, 1, 10);
        for (int i = first; i < h[hart].prog.size(); i++) begin
          crw_op o = h[hart].prog[i];
          if (crw_is_store(o.op)) o.sdata = model.fresh_value(o.addr, crw_size(o.op));
          else if (o.op == CRW_OP_SC || o.op == CRW_OP_AMOSWAP) o.sdata = model.fresh_value(o.addr, 4);
        end
      end
      @(h[hart].vif.cb);
    end
  endtask

  virtual task body();
    bit [31:0] words[bit [31:0]];
    bit [31:0] ce_w[$];
    bit [31:0] ue_w[$];
    bit [38:0] ue_cw[$];
    bit [31:0] value;
    bit [31:0] p0;
    bit [31:0] cnt;
    bit [31:0] rec;
    longint    give_up;

    settle(CRW_TB_PRIV0, 256);
    settle(CRW_TB_PRIV1, 256);
    settle(CRW_TB_DMA, 256);
    while (ce_w.size() + ue_w.size() < CES + UES) begin
      bit [31:0] a = ECC_AREA + 32'h8000 + 4 * $urandom_range(0, 4095);
      bit [38:0] cw;
      // No two planted words sit in neighbouring rows of one bank, because a
      // CE found while the write-back register still holds the previous one
      // is left in place and counted again in the next pass.
      if (words.exists(a) || words.exists(a + 32) || words.exists(a - 32)) continue;
      words[a] = 1;
      if (ce_w.size() < CES) begin
        plant(a, $urandom_range(0, 38), -1, cw);
        ce_w.push_back(a);
        known[a] = crw_ecc_code::correct(cw);
      end else begin
        int x = $urandom_range(0, 38);
        int y;
        do y = $urandom_range(0, 38); while (y == x);
        plant(a, x, y, cw);
        ue_w.push_back(a);
        ue_cw.push_back(cw);
      end
    end
    csr_wr(0, CRW_CSR_ECCCTL, 0);
    clear_errors(0);
    csr_wr(0, CRW_CSR_ECCSCRUB, 0);
    csr_rd(0, CRW_CSR_ECCSCRUB, value);
    p0 = value[31:16];
    csr_wr(0, CRW_CSR_ECCCTL, CTL_SCRUB | CTL_UEIE);
    for (int k = 0; k < 2; k++) h[k].gap_pct = 20;
    fork
      dma_traffic();
      hart_traffic(0);
      hart_traffic(1);
    join_none

    // two full passes after the planting
    give_up = crw_log::now + 60000;
    do begin
      env.cycles(512);
      csr_rd(1, CRW_CSR_ECCSCRUB, value);
    end while (value[31:16] < p0 + 2 && crw_log::now < give_up);
    stop = 1;
    wait_quiet();
    env.axi.wait_idle();
    csr_wr(0, CRW_CSR_ECCCTL, CTL_UEIE);
    csr_rd(1, CRW_CSR_ECCSCRUB, value);
    expect_true(value[31:16] >= p0 + 2, "scrub passes not counted", 1, 0, $sformatf("PASSES %0d or more", p0 + 2),
                $sformatf("PASSES %0d", value[31:16]));
    crw_log::note($sformatf("scrub passes: %0d before, %0d after", p0, value[31:16]));

    foreach (ce_w[i]) expect_clean("CE corrected in the RAM by the scrubber", ce_w[i], known[ce_w[i]]);
    foreach (ue_w[i]) expect_cw("UE left in place by the scrubber", ue_w[i], ue_cw[i]);
    csr_rd(0, CRW_CSR_ECCCNT, cnt);
    expect_true(cnt[15:0] == CES, "CEs counted by the scrubber", 0, 0, $sformatf("%0d", CES), $sformatf("%0d", cnt[15:0]));
    expect_true(cnt[31:16] >= UES * (value[31:16] - p0 - 1) && cnt[31:16] <= UES * (value[31:16] - p0 + 1),
                "UEs counted by the scrubber", 0, 0,
                $sformatf("%0d to %0d", UES * (value[31:16] - p0 - 1), UES * (value[31:16] - p0 + 1)),
                $sformatf("%0d", cnt[31:16]));
    csr_rd(0, CRW_CSR_ECCREC, rec);
    expect_true((rec & (REC_VALID | REC_UE | REC_OVF | 32'h18)) == (REC_VALID | REC_UE | REC_OVF | (AGENT_SCRUB << 3)),
                "record after a scrub pass", 0, 0, "UE of the scrubber with OVF", rec_text(rec));
    begin
      bit [31:0] a;
      csr_rd(0, CRW_CSR_ECCADDR, a);
      expect_true(ue_w.size() > 0 && (a inside {[0:32'h1fffc]}) && words.exists(a), "address of the recorded UE", 0, a,
                  "a planted word", $sformatf("0x%08h", a));
    end
    expect_true(irq_at(crw_log::now) === 1'b1, "ecc_irq with a UE recorded and UEIE set", 0, 0, "1", "0");
    foreach (ue_w[i]) repair(ue_w[i]);
    csr_wr(0, CRW_CSR_ECCCTL, 0);
    count_case("scrub passes under traffic");
    expect_cases('{"scrub passes under traffic"});
  endtask
endclass

// ---------------------------------------------------------------- reset
// Reset alone returns every ECC register to its reset value and keeps the
// TCM. Reset in mid-traffic of partial stores, AMOs and partial DMA beats at
// one bank leaves no half-written or poisoned word. Reset drops a pending
// write-back, so its word keeps the CE. Reset during an initialization
// started in c leaves rows 0 to r - c zero and the others as they were. After
// reset the scrub starts again at row 0, so at the shortest interval on idle
// banks the first pass completes 4096 cycles after SCRUB is set. An access
// in the first cycle after reset finds and records a CE as usual.
class crw_test_ecc_reset extends crw_test_ecc;
  bit stop;

  function new(crw_env env);
    super.new(env);
    crw_log::watchdog = 200000;
  endfunction

  task automatic check_reset_values(string what);
    for (int k = 0; k < 2; k++) begin
      csr_expect(k, CRW_CSR_ECCCTL, 32'hffff_ffff, 0, {what, ": eccctl"});
      csr_expect(k, CRW_CSR_ECCSCRUB, 32'hffff_ffff, SCRUB_RST, {what, ": eccscrub"});
      csr_expect(k, CRW_CSR_ECCREC, 32'hffff_ffff, 0, {what, ": eccrec"});
      csr_expect(k, CRW_CSR_ECCADDR, 32'hffff_ffff, 0, {what, ": eccaddr"});
      csr_expect(k, CRW_CSR_ECCCNT, 32'hffff_ffff, 0, {what, ": ecccnt"});
      csr_expect(k, CRW_CSR_ECCINJ, 32'hffff_ffff, 0, {what, ": eccinj"});
    end
    expect_true(irq_at(crw_log::now) === 1'b0, {what, ": ecc_irq"}, 0, 0, "0", "1");
  endtask

  task automatic reset_alone();
    bit [31:0] w = ECC_AREA + 32'h40 + 4 * 5;
    bit [38:0] cw;
    crw_op     o = ld(CRW_OP_LW, w);
    crw_op     s;
    plant(w, $urandom_range(0, 38), -1, cw);
    h[0].exec(o);
    csr_wr(0, CRW_CSR_ECCSCRUB, 32'h0000_0005);
    csr_wr(0, CRW_CSR_ECCCTL, CTL_SCRUB | CTL_CEIE | CTL_UEIE);
    csr_wr(0, CRW_CSR_ECCINJ, INJ_ARM | 32'd3);
    csr_wr(1, CRW_CSR_ECCINJ, INJ_ARM | INJ_DOUBLE | 32'h0000_0501);
    quiet_cycles(4);
    expect_true(irq_at(crw_log::now) === 1'b1, "ecc_irq before the reset", 0, w, "1", "0");
    reset_now();
    expect_true(irq_at(env.reset_cycle + 2) === 1'b0, "ecc_irq not low in r + 2", 0, w, "0", "1");
    check_reset_values("after a reset");
    check_word_everywhere("word kept across the reset", w, known[w]);
    s = st(CRW_OP_SW, w, model.fresh_value(w, 4));
    h[0].push(s);
    drain(0);
    expect_clean("store after the reset, injection no longer armed", w, s.sdata);
    known[w] = s.sdata;
    count_case("reset alone");
  endtask

  // SCRUB set by a request in c with INTERVAL 0 and every bank idle: the
  // first read falls due in c + 2, rows 0 to 4095 are read in c + 2 to
  // c + 4097, so PASSES reads 1 from c + 4099.
  task automatic first_pass();
    bit [31:0] value;
    bit [31:0] after;
    bit [31:0] late;
    bit        error;
    bit        error2;
    longint    c;
    csr_wr(0, CRW_CSR_ECCSCRUB, 0);
    csr_now(0, 1, CRW_CSR_ECCCTL, CTL_SCRUB, value, c);
    fork
      begin
        csr_at(0, c + ROWS + 2, 0, CRW_CSR_ECCSCRUB, 0, value, error);
        csr_at(0, c + ROWS + 4, 0, CRW_CSR_ECCSCRUB, 0, late, error);
      end
      csr_at(1, c + ROWS + 3, 0, CRW_CSR_ECCSCRUB, 0, after, error2);
    join
    expect_true(value[31:16] == 0, "PASSES in the cycle after the last row of the first pass was read", 0, 0, "0",
                $sformatf("%0d", value[31:16]));
    expect_true(after[31:16] == 1, "PASSES two cycles after the first pass from reset", 1, 0, "1",
                $sformatf("%0d", after[31:16]));
    expect_true(late[31:16] == 1, "PASSES three cycles after the first pass from reset", 0, 0, "1",
                $sformatf("%0d", late[31:16]));
    step_to(crw_log::now + 1);
    csr_wr(0, CRW_CSR_ECCCTL, 0);
    count_case("first scrub pass after reset");
  endtask

  // A CE found by a load of hart 0 loads the write-back register while both
  // harts and the DMA port keep requesting the bank, so requests accepted
  // before the reset are still offered in r and r + 1. The write-back can
  // be made before r only when the bank was idle, and never from r + 2 on,
  // when the block grants nothing and reset drops the register, so then the
  // word keeps its CE.
  task automatic writeback_dropped(int n);
    int        bank = (n + 6) % BANKS;
    bit [31:0] w    = ECC_AREA + 32'h100 + 32'h20 * n + 4 * bank;
    bit [38:0] cw;
    crw_op     o    = ld(CRW_OP_LW, w);
    longint    r;
    longint    written = -1;
    plant(w, $urandom_range(0, 38), -1, cw);
    step_to(crw_log::now + 1);
    for (int k = 1; k <= 40; k++) h[1].push(ld(CRW_OP_LW, ECC_AREA + 32'h1000 + 32'h20 * k + 4 * bank));
    for (int k = 0; k < 8; k++) dma.master.start_read(ECC_AREA + 32'h1800 + 32'h20 * k + 4 * bank, 0, 2, CRW_AXI_INCR);
    step_to(crw_log::now + 2);
    h[0].push(o);
    for (int k = 1; k <= 40; k++) h[0].push(ld(CRW_OP_LW, ECC_AREA + 32'h1400 + 32'h20 * k + 4 * bank));
    fork
      begin
        longint give_up = crw_log::now + 60;
        while (cw_read(w) == cw && crw_log::now < give_up) step_to(crw_log::now + 1);
        if (cw_read(w) != cw) written = crw_log::now;
      end
    join_none
    h[0].wait_done(o);
    env.cycles(4);
    crw_reset_ctl::hold = 4;
    crw_reset_ctl::assert_req = 1;
    while (!env.in_reset) env.cycles(1);
    r = env.reset_cycle;
    h[0].prog.delete();
    h[1].prog.delete();
    while (env.in_reset) env.cycles(1);
    env.cycles(2);
    wait_quiet();
    env.axi.wait_idle();
    wait_edge(o.t_rsp + 62);
    check_value("load finding the CE before the reset", 0, o, known[w], o.rdata);
    if (written < 0) begin
      expect_cw("CE kept after a reset dropped its write-back", w, cw);
      count_case("write-back dropped by reset");
    end else begin
      expect_true(written <= r + 1, "write-back made after the reset stopped the block", -1, w,
                  $sformatf("by cycle %0d or never", r + 1), $sformatf("cycle %0d", written));
      expect_clean("word written back before the reset took effect", w, known[w]);
    end
    crw_log::note($sformatf("write-back round %0d: CE read in %0d, reset in %0d, word %s", n, o.t_rsp - 2, r,
                            (written < 0) ? "kept with its CE" : $sformatf("written back in %0d", written)));
    repair(w);
  endtask

  // Both harts and the DMA port hammer one bank with partial writes and
  // AMOs, so fills are granted whose write grants come after r + 1
  task automatic reset_traffic(int n);
    int        bank = (n * 3 + 2) % BANKS;
    bit [31:0] words[$];
    for (int i = 0; i < 16; i++) words.push_back(ECC_AREA + 32'h1000 + 32'h20 * (16 * n + i) + 4 * bank);
    stop = 0;
    fork
      for (int k = 0; k < 2; k++) begin
        automatic int hart = k;
        fork
          while (!stop) begin
            if (h[hart].prog.size() < 4) begin
              bit [31:0] a = words[$urandom_range(0, 15)];
              int        r = $urandom_range(0, 3);
              if (r == 0) h[hart].push(atomic_op(CRW_OP_AMOADD, a, $urandom_range(1, 255)));
              else if (r == 1) h[hart].push(st(CRW_OP_SB, a + $urandom_range(0, 3), model.fresh_value(a, 1)));
              else if (r == 2) h[hart].push(st(CRW_OP_SH, a + 2 * $urandom_range(0, 1), model.fresh_value(a, 2)));
              else h[hart].push(ld(CRW_OP_LW, a));
            end
            @(h[hart].vif.cb);
          end
        join_none
      end
      while (!stop) begin
        if (dma.pending() < 4) begin
          crw_axi_burst b;
          bit [63:0]    data;
          bit [31:0]    a = words[$urandom_range(0, 15)];
          bit [3:0]     m = 4'($urandom_range(1, 14));
          dma_beat(a, a[2] ? {m, 4'h0} : {4'h0, m}, b, data);
        end
        @(h[0].vif.cb);
      end
    join_none
    env.cycles($urandom_range(40, 160));
    crw_reset_ctl::hold = 4 + $urandom_range(0, 3);
    crw_reset_ctl::assert_req = 1;
    while (!env.in_reset) env.cycles(1);
    stop = 1;
    h[0].prog.delete();
    h[1].prog.delete();
    while (env.in_reset) env.cycles(1);
    env.cycles(2);
    wait_quiet();
    env.axi.wait_idle();
    foreach (words[i]) begin
      bit [38:0] cw = cw_read(words[i]);
      crw_log::checks++;
      if (crw_ecc_code::syndrome(cw) != 0)
        crw_log::fail($sformatf("round %0d: word not a clean codeword after a reset in mid-traffic", n), -1, 0, "ram",
                      words[i], "syndrome 0", $sformatf("codeword 0x%010h syndrome 0x%02h", cw, crw_ecc_code::syndrome(cw)));
    end
    check_reset_values($sformatf("round %0d: after a reset in mid-traffic", n));
    count_case("reset in mid-traffic");
  endtask

  task automatic reset_in_init(int n);
    bit [38:0] snap[int];
    longint    w;
    longint    r;
    bit [31:0] value;
    int        cut = $urandom_range(16, INIT_ROWS - 16);
    int        zero_bad;
    int        kept_bad;
    for (int b = 0; b < BANKS; b++)
      for (int row = 0; row < ROWS; row++) snap[b * ROWS + row] = cw_read(word_at(b, row));
    csr_now(0, 1, CRW_CSR_ECCCTL, CTL_INIT, value, w);
    wait_edge(w + cut - 2);
    crw_reset_ctl::hold = 4;
    crw_reset_ctl::assert_req = 1;
    while (!env.in_reset) env.cycles(1);
    r = env.reset_cycle;
    while (env.in_reset) env.cycles(1);
    env.cycles(2);
    for (int b = 0; b < BANKS; b++) begin
      for (int row = 0; row < ROWS; row++) begin
        bit [38:0] cw = cw_read(word_at(b, row));
        if (w + 1 + row <= r + 1) begin
          if (cw != 0) zero_bad++;
        end else if (cw != snap[b * ROWS + row]) kept_bad++;
      end
    end
    expect_true(zero_bad == 0, "rows 0 to r - c not zero after a reset during the initialization", -1, 0,
                "0 rows", $sformatf("%0d rows", zero_bad));
    expect_true(kept_bad == 0, "rows after r - c changed by an initialization cut by reset", -1, 0, "0 rows",
                $sformatf("%0d rows", kept_bad));
    csr_expect(0, CRW_CSR_ECCCTL, 32'hffff_ffff, 0, "INIT after a reset during the initialization");
    crw_log::note($sformatf("round %0d: INIT in %0d, reset in %0d (row %0d)", n, w, r, r - w - 1));
    count_case("reset during an initialization");
  endtask

  // Requests queued in reset are presented from the first cycle after it
  task automatic first_cycle(int n);
    bit [31:0] w = ECC_AREA + 32'h80 + 32'h20 * n + 4 * (n % 8);
    bit [31:0] u = ECC_AREA + 32'h80 + 32'h20 * n + 4 * ((n + 3) % 8);
    bit [38:0] cw;
    crw_op     o = ld(CRW_OP_LW, w);
    crw_op     s = st(CRW_OP_SW, u, model.fresh_value(u, 4));
    plant(w, $urandom_range(0, 38), -1, cw);
    crw_reset_ctl::hold = 4;
    crw_reset_ctl::assert_req = 1;
    while (!env.in_reset) env.cycles(1);
    h[0].push(o);
    h[1].push(s);
    while (env.in_reset) env.cycles(1);
    h[0].wait_done(o);
    drain(1);
    quiet_cycles(6);
    check_value("load in the first cycle after reset", 0, o, known[w], o.rdata);
    check_errors(1, "CE found in the first cycle after reset", rec_of(0, 0, 0, crw_ecc_code::syndrome(cw)), w, 1, 0);
    expect_clean("CE word written back after reset", w, known[w]);
    expect_clean("store in the first cycle after reset", u, s.sdata);
    known[u] = s.sdata;
    count_case("access in the first cycle after reset");
  endtask

  virtual task body();
    settle(ECC_AREA, 8 * 16);
    settle(ECC_AREA + 32'h1000, 8 * 64);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    reset_alone();
    first_pass();
    for (int n = 0; n < 4; n++) writeback_dropped(n);
    for (int n = 0; n < 3; n++) reset_traffic(n);
    for (int n = 0; n < 2; n++) first_cycle(n);
    for (int n = 0; n < 2; n++) reset_in_init(n);
    expect_cases('{"reset alone", "first scrub pass after reset", "write-back dropped by reset", "reset in mid-traffic",
                   "reset during an initialization", "access in the first cycle after reset"});
  endtask
endclass

// ---------------------------------------------------------------- worst-case load latency with SECDED
// The latency test with the traffic of the SECDED change at the hot bank:
// partial stores and AMOs of both harts, narrow and sparse DMA writes, and a
// stuck bit in each of the hot words, flipped back through the backdoor
// whenever a write or a write-back has cleaned it, so fills and reads keep
// finding a CE there. The stuck bits are spread over HOT words of the bank
// because the model's cost grows with the square of the errors found in one
// word.
class crw_test_latency_ecc extends crw_test;
  localparam int HOT = 16;

  int loads  = 100000;
  bit stop;

  function new(crw_env env);
    super.new(env);
    void'($value$plusargs("LOADS=%d", loads));
    crw_log::watchdog = 12 * loads + 100000;
  endfunction

  function bit [31:0] hot_word(int bank, int k);
    return CRW_TB_SHARED + 32 * k + 4 * bank;
  endfunction

  virtual task body();
    int        bank   = 3;
    int        issued = 0;
    int        worst  = 0;
    int        stuck[HOT];
    int        flips  = 0;
    int        hist[int];
    longint    start  = crw_log::now;
    crw_op     q[$];
    bit [31:0] hot    = hot_word(bank, 0);
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    h[0].same_cycle_pct = 100;
    h[0].commit_delay_max = 0;
    preload(0, CRW_TB_PRIV0, 32'h1000);
    preload(1, CRW_TB_PRIV1, 32'h1000);
    preload(0, CRW_TB_SHARED, 32 * HOT);
    wait_quiet();
    foreach (stuck[k]) stuck[k] = $urandom_range(0, 38);
    fork
      // stuck bits of the hot words, one word looked at per cycle
      begin
        int k = 0;
        while (!stop) begin
          @(h[0].vif.cb);
          #0.5;
          if (crw_ecc_code::syndrome(env.bd_read_cw(hot_word(bank, k))) == 0) begin
            env.bd_flip(hot_word(bank, k), stuck[k]);
            flips++;
          end
          k = (k + 1) % HOT;
        end
      end
      // other hart: the hot bank every cycle, with partial stores and AMOs
      begin
        int n = 0;
        while (!stop) begin
          if (h[1].prog.size() < 3) begin
            int r = n % 8;
            bit [31:0] a = CRW_TB_PRIV1 + 32 * $urandom_range(0, 127) + 4 * bank;
            hot = hot_word(bank, $urandom_range(0, HOT - 1));
            if (r == 0) h[1].push(mk(CRW_OP_AMOADD, hot, 1));
            else if (r == 3) h[1].push(mk(CRW_OP_SB, hot + $urandom_range(0, 3), $urandom()));
            else if (r == 5) h[1].push(mk(CRW_OP_SH, a + 2 * $urandom_range(0, 1), $urandom()));
            else if (r == 6) h[1].push(mk(CRW_OP_AMOOR, a, $urandom()));
            else h[1].push(mk(CRW_OP_LW, (r == 7) ? hot : CRW_TB_PRIV0 + 32 * $urandom_range(0, 127) + 4 * bank));
            n++;
          end
          @(h[1].vif.cb);
        end
      end
      // DMA: narrow and sparse writes into the hot bank
      begin
        int n = 0;
        while (!stop) begin
          if (dma.pending() < 6) begin
            bit [31:0] a = (n % 5 == 0) ? hot_word(bank, $urandom_range(0, HOT - 1))
                                        : CRW_TB_DMA + 32 * $urandom_range(0, 127) + 4 * bank;
            bit [63:0] data[$];
            bit [7:0]  strb[$];
            bit [3:0]  m = (n % 3 == 0) ? 4'hf : 4'($urandom_range(1, 14));
            data.push_back({$urandom(), $urandom()});
            strb.push_back(a[2] ? {m, 4'h0} : {4'h0, m});
            dma.master.start_write({a[31:3], 3'b000}, 0, 3, CRW_AXI_INCR, data, strb);
            n++;
          end
          @(h[0].vif.cb);
        end
      end
      // own hart: partial and whole stores keep the buffer full, AMOs now
      // and then, loads to other rows and to the hot word
      begin
        int n = 0;
        while (issued < loads) begin
          while (h[0].prog.size() < 4) begin
            crw_op o;
            int    r = $urandom_range(0, 15);
            if (r < 5) o = mk(CRW_OP_SW, CRW_TB_PRIV0 + 32'h800 + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
            else if (r < 7) o = mk(CRW_OP_SB, CRW_TB_PRIV0 + 32'h800 + 32 * $urandom_range(0, 63) + 4 * bank + $urandom_range(0, 3), $urandom());
            else if (r == 7) o = mk(CRW_OP_SH, CRW_TB_PRIV0 + 32'h800 + 32 * $urandom_range(0, 63) + 4 * bank, $urandom());
            else if (r == 8 && n % 8 == 0) o = mk(CRW_OP_AMOADD, CRW_TB_PRIV0 + 32'hc00 + 32 * $urandom_range(0, 15) + 4 * bank, 1);
            else begin
              o = mk(CRW_OP_LW, (r == 9) ? hot_word(bank, $urandom_range(0, HOT - 1))
                                         : CRW_TB_PRIV0 + 32 * $urandom_range(0, 63) + 4 * bank);
              if (r != 9 && $urandom_range(0, 9) == 0) o.addr += 2;
              q.push_back(o);
              issued++;
            end
            n++;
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
    env.axi.wait_idle();
    while (q.size() > 0) begin
      crw_op o = q.pop_front();
      int lat = o.t_rsp - o.t_issue;
      if (!o.killed && !o.fault) begin
        hist[lat]++;
        if (lat > worst) worst = lat;
      end
    end
    // the hot words clean again for the closing read-back
    for (int k = 0; k < HOT; k++) h[0].push(mk(CRW_OP_SW, hot_word(bank, k), $urandom()));
    h[0].push(fence(4'b0001, 4'b0001));
    wait_quiet();
    foreach (hist[l]) crw_log::note($sformatf("load latency %0d: %0d loads", l, hist[l]));
    crw_log::note($sformatf("%0d loads in %0d cycles, stores held at the port in %0d cycles, stuck bits set again %0d times",
                            issued, crw_log::now - start, h[0].store_stalls, flips));
    crw_log::measure("worst_load_latency_ecc", worst, "8", worst <= 8);
    expect_true(worst <= 8, "worst-case load latency", 0, hot, "8 cycles or fewer", $sformatf("%0d cycles", worst));
    expect_true(flips > 0, "stuck bits never found clean", 0, hot, "one or more", "none");
  endtask
endclass

// ---------------------------------------------------------------- kept word with a UE
// Hart 1 loads from bank B in every cycle while hart 0 makes a load to bank
// B and then a misaligned load over word W in bank A and a word in bank B,
// with two bits of W flipped. When hart 1 wins bank B, W is granted first and
// kept until the second word is granted in a later pass, and the load must
// still fault for the UE of the kept word.
class crw_test_ecc_kept_ue extends crw_test_ecc;
  localparam int        ROUNDS = 32;
  localparam bit [31:0] AREA   = ECC_AREA + 32'h5000;

  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    settle(AREA, 8 * 64);
    for (int k = 0; k < 2; k++) begin
      h[k].gap_pct          = 0;
      h[k].commit_delay_max = 0;
    end
    for (int n = 0; n < ROUNDS; n++) begin
      int        bank_a = n % 7;
      bit [31:0] w      = word_at(bank_a, row_of(AREA) + n);
      bit [38:0] planted;
      crw_op     o;
      int        a;
      int        b;
      a = $urandom_range(0, 38);
      do b = $urandom_range(0, 38); while (b == a);
      plant(w, a, b, planted);
      // different rows, so that no load of hart 1 waits for an older one
      for (int i = 0; i < 12; i++)
        h[1].push(ld(CRW_OP_LW, word_at(bank_a + 1, row_of(AREA) + 32 + (n + i) % 32)));
      env.cycles(2 + n % 3);
      // A load of hart 0 to bank B just before moves the round-robin pointer
      // past hart 0, so hart 1 has the turn at bank B in the next cycle.
      h[0].push(ld(CRW_OP_LW, word_at(bank_a + 1, row_of(AREA) + 48 + n % 16)));
      o = ld(CRW_OP_LW, w + 2);
      h[0].exec(o);
      check_fault($sformatf("round %0d: misaligned load over a UE", n), o, 1, CRW_CAUSE_LD_ACC);
      if (o.t_rsp > o.t_issue + 2) count_case("first word kept with a UE");
      h[1].wait_quiet();
      repair(w);
    end
    expect_cases('{"first word kept with a UE"});
  endtask
endclass

// ---------------------------------------------------------------- throughput with store widths
// The throughput mixes with stores of random width, so partial stores take a
// fill and a write grant, and a mix of partial stores only.
class crw_test_throughput_widths extends crw_test;
  int ops = 6000;
  bit stop;
  int missed;

  function new(crw_env env);
    super.new(env);
    void'($value$plusargs("OPS=%d", ops));
  endfunction

  task automatic one_mix(string name, int store_pct, bit partial_only);
    longint acc0[2];
    longint start;
    longint cycles;
    for (int k = 0; k < 2; k++) begin
      int first = h[k].prog.size();
      h[k].gap_pct          = 0;
      h[k].same_cycle_pct   = 100;
      h[k].commit_delay_max = 0;
      random_ops(k, k ? CRW_TB_PRIV1 : CRW_TB_PRIV0, 4096, ops, store_pct, 0, 0, 0);
      for (int i = first; i < h[k].prog.size(); i++) begin
        crw_op o = h[k].prog[i];
        if (crw_is_store(o.op)) begin
          bit [4:0] widths[3] = '{CRW_OP_SB, CRW_OP_SH, CRW_OP_SW};
          o.op   = partial_only ? widths[$urandom_range(0, 1)] : widths[$urandom_range(0, 2)];
          o.addr = o.addr & ~(crw_size(o.op) - 1);
        end
      end
    end
    env.cycles(20);
    start = crw_log::now;
    for (int k = 0; k < 2; k++) acc0[k] = h[k].accepted;
    env.cycles(ops * 3 / 4);
    cycles = crw_log::now - start;
    for (int k = 0; k < 2; k++) begin
      real rate = real'(h[k].accepted - acc0[k]) / real'(cycles);
      crw_log::measure($sformatf("accesses_per_cycle_widths_%s_hart%0d", name, k), rate, "0.85", rate >= 0.85);
      expect_true(rate >= 0.85, $sformatf("accesses per cycle, %s, hart %0d", name, k), k, 0, "0.85 or more",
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
    one_mix("loads", 0, 0);
    one_mix("stores30", 30, 0);
    one_mix("stores100", 100, 0);
    one_mix("partial100", 100, 1);
    stop = 1;
    env.axi.wait_idle();
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_ecc(string name, crw_env env);
  case (name)
    "ecc_init_random":         begin crw_test_ecc_init_random t = new(env);          return t; end
    "ecc_init_traffic":        begin crw_test_ecc_init_traffic t = new(env);         return t; end
    "ecc_ops_ce":              begin crw_test_ecc_ops t = new(env, 0);               return t; end
    "ecc_ops_ue":              begin crw_test_ecc_ops t = new(env, 1);               return t; end
    "ecc_inject":              begin crw_test_ecc_inject t = new(env);               return t; end
    "ecc_s4_inject_both":      begin crw_test_ecc_s4_inject_both t = new(env);       return t; end
    "ecc_csr_same_cycle":      begin crw_test_ecc_csr_same_cycle t = new(env);       return t; end
    "ecc_s1_amo_writeback":    begin crw_test_ecc_s1_amo_writeback t = new(env);     return t; end
    "ecc_s1_store_loading":    begin crw_test_ecc_s1_store_loading t = new(env);     return t; end
    "ecc_s1_init_pending":     begin crw_test_ecc_s1_init_pending t = new(env);      return t; end
    "ecc_s2_scrub_after_amo":  begin crw_test_ecc_s2 t = new(env, 1);                return t; end
    "ecc_s2_scrub_after_fill": begin crw_test_ecc_s2 t = new(env, 0);                return t; end
    "ecc_scrub_pass":          begin crw_test_ecc_scrub_pass t = new(env);           return t; end
    "ecc_writeback_hit":       begin crw_test_ecc_writeback_hit t = new(env);        return t; end
    "ecc_reset":               begin crw_test_ecc_reset t = new(env);                return t; end
    "latency_ecc":             begin crw_test_latency_ecc t = new(env);              return t; end
    "throughput_widths":       begin crw_test_throughput_widths t = new(env);        return t; end
    "ecc_kept_ue":             begin crw_test_ecc_kept_ue t = new(env);              return t; end
    default: return null;
  endcase
endfunction
