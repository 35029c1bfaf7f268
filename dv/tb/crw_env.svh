// ============================================================================
// crw_env.svh : clock loop tying harts, DMA and model together
// ============================================================================

// ---------------------------------------------------------------- ecc_irq trace
// The last 100,000 cycles are kept
class crw_irq_monitor;
  logic level[longint];

  function logic level_at(longint cycle);
    return level.exists(cycle) ? level[cycle] : 1'bx;
  endfunction
endclass

// One ECC CSR request accepted at a hart port, checked with its response
class crw_csr_seen;
  int        hart;
  longint    t;
  bit        write;
  bit [11:0] addr;
  bit [31:0] wdata;
  logic      rsp_valid;
  logic      rsp_error;
  logic [31:0] rdata;
endclass

class crw_irq_seen;
  longint t;
  logic   level;
endclass

class crw_env;
  crw_ref_model       model;
  crw_hart_agent      hart[2];
  crw_dma_agent       dma;
  crw_axi_master      axi;
  virtual crw_hart_if vif[2];
  virtual crw_ecc_if  eif;
  crw_backdoor        bd;
  crw_irq_monitor     irq_mon;
  crw_csr_seen        csr_open[2];
  crw_csr_seen        csr_wait[$];
  crw_irq_seen        irq_wait[$];
  longint             ecc_csr_checked;
  bit                 in_reset;
  bit                 closed;
  longint             reset_leave;
  longint             resets;
  longint             reset_cycle = -1;
  longint             irq_quiet_until = 2;
  longint             irq_high_cycles;
  longint             irq_unchecked;
  realtime            edge_time;

  function new(virtual crw_hart_if vif0, virtual crw_hart_if vif1, virtual crw_axi_if axi_vif,
               virtual crw_ecc_if ecc_vif);
    string seen;
    model   = new();
    vif[0]  = vif0;
    vif[1]  = vif1;
    eif     = ecc_vif;
    irq_mon = new();
    if (!crw_ecc_code::table_ok(seen))
      crw_log::fail("ECC check-bit table", -1, 0, "-", 0, "rows of the specification", seen);
    hart[0] = new(0, vif0, model);
    hart[1] = new(1, vif1, model);
    axi     = new(axi_vif);
    dma     = new(axi, model);
  endfunction

  // Every edge: sample both harts, then drive the next cycle one time unit
  // later, then add same-cycle store data once ready has settled.
  task run();
    fork
      forever begin
        bit rst;
        @(vif[0].cb);
        crw_log::now++;
        edge_time = $realtime;
        rst = (vif[0].cb.rst_ni !== 1'b1);
        if (rst && !in_reset) begin
          resets++;
          reset_cycle = crw_log::now;
          if (crw_log::trace) $display("crw_tb: trace %0d reset seen at this edge", crw_log::now);
        end
        if (!rst && in_reset) irq_quiet_until = crw_log::now + 2;
        in_reset = rst;
        closed = rst && crw_log::now >= reset_cycle + 2;
        check_irq(closed);
        for (int h = 0; h < 2; h++) watch_csr(h, closed);
        for (int h = 0; h < 2; h++) hart[h].sample(crw_log::now);

        // Cycles r and r + 1 run as usual, and what is still open after
        // them is dropped.
        if (rst && crw_log::now == reset_cycle + 1) begin
          for (int h = 0; h < 2; h++) hart[h].enter_reset(reset_cycle);
          model.on_reset(reset_cycle);
        end
        ecc_resolve(0);
        #1;
        for (int h = 0; h < 2; h++) hart[h].drive(crw_log::now);
        #1;
        for (int h = 0; h < 2; h++) hart[h].drive_late();
      end
    join_none
  endtask

  // ECC CSR requests of either hart, from the test or the agent: a write is
  // applied to the model in its cycle, and every response is checked
  // against the register as it was in the cycle of the request. The check
  // waits until every read made before that cycle has been reported to the
  // model, because an AMO or a DMA beat reports its reads at its response.
  function void watch_csr(int h, bit rst);
    crw_csr_seen q = csr_open[h];
    csr_open[h] = null;
    if (rst) return;
    if (q != null) begin
      q.rsp_valid = vif[h].cb.csr_rsp_valid;
      q.rsp_error = vif[h].cb.csr_rsp_error;
      q.rdata     = vif[h].cb.csr_rsp_rdata;
      csr_wait.push_back(q);
    end
    if (vif[h].cb.csr_req_valid === 1'b1 && vif[h].cb.csr_req_ready === 1'b1
        && vif[h].cb.csr_req_addr[11:4] == CRW_CSR_ECC_BLOCK) begin
      q = new();
      q.hart  = h;
      q.t     = crw_log::now;
      q.write = vif[h].cb.csr_req_write;
      q.addr  = vif[h].cb.csr_req_addr;
      q.wdata = vif[h].cb.csr_req_wdata;
      csr_open[h] = q;
      if (crw_log::trace)
        $display("crw_tb: trace %0d h%0d csr %s 0x%03h wdata 0x%08h", q.t, h, q.write ? "write" : "read", q.addr,
                 q.wdata);
      if (q.write && q.addr >= CRW_CSR_ECCCTL && q.addr <= CRW_CSR_ECCINJ)
        model.ecc_csr_write(h, q.addr, q.wdata, q.t);
    end
  endfunction

  function void csr_judge(crw_csr_seen q);
    string expected;
    bit    exists = q.addr >= CRW_CSR_ECCCTL && q.addr <= CRW_CSR_ECCINJ;
    string op = q.write ? "csrw" : "csrr";
    int    h = q.hart;
    crw_log::checks++;
    ecc_csr_checked++;
    if (q.rsp_valid !== 1'b1)
      crw_log::fail("ECC CSR response", h, 0, op, {20'd0, q.addr}, "one cycle after the request", "none");
    else if (q.rsp_error !== !exists)
      crw_log::fail("ECC CSR error response", h, 0, op, {20'd0, q.addr}, exists ? "no error" : "error",
                    $sformatf("error %0d", q.rsp_error));
    else if (!exists && q.rdata !== 0)
      crw_log::fail("ECC CSR error data", h, 0, op, {20'd0, q.addr}, "0", $sformatf("0x%08h", q.rdata));
    else if (exists && !model.ecc.csr_check(h, q.addr, q.t, q.rdata, expected))
      crw_log::fail(q.write ? "ECC CSR write returns the old value" : "ECC CSR read", h, 0, op,
                    {20'd0, q.addr}, expected, $sformatf("0x%08h (request in cycle %0d)", q.rdata, q.t));
  endfunction

  // Every read granted before cycle t has answered, so its errors are known
  function bit reads_known(longint t);
    if (dma.reads_before(t)) return 0;
    for (int h = 0; h < 2; h++)
      foreach (hart[h].inflight[i])
        if (crw_reads_mem(hart[h].inflight[i].op) && hart[h].inflight[i].t_issue < t && !hart[h].inflight[i].answered)
          return 0;
    return 1;
  endfunction

  // Checks waiting for their reads, or all of them at the end of a test
  function void ecc_resolve(bit all);
    while (csr_wait.size() > 0 && (all || reads_known(csr_wait[0].t))) csr_judge(csr_wait.pop_front());
    while (irq_wait.size() > 0 && (all || reads_known(irq_wait[0].t - 1))) begin
      crw_irq_seen q = irq_wait.pop_front();
      int          want = model.ecc.irq_expect(q.t);
      crw_log::checks++;
      if (want == 2) irq_unchecked++;
      else if (q.level != want)
        crw_log::fail("ecc_irq", -1, 0, "-", 0, $sformatf("%0d in cycle %0d", want, q.t), $sformatf("%0d", q.level));
    end
  endfunction

  // ecc_irq of the cycle that ended at this edge, against the model's record
  function void check_irq(bit rst);
    crw_irq_seen q;
    logic        seen = eif.cb.ecc_irq;
    irq_mon.level[crw_log::now] = seen;
    if (irq_mon.level.exists(crw_log::now - 100000)) irq_mon.level.delete(crw_log::now - 100000);
    if (rst || crw_log::now <= irq_quiet_until) return;
    if (seen === 1'b1) irq_high_cycles++;
    if (seen !== 1'b0 && seen !== 1'b1) begin
      crw_log::checks++;
      crw_log::fail("ecc_irq unknown", -1, 0, "-", 0, "0 or 1", "x");
      return;
    end
    q = new();
    q.t     = crw_log::now;
    q.level = seen;
    irq_wait.push_back(q);
  endfunction

  // ------------------------------------------------------------- backdoor
  // Every call works between edges, so a change lands after the writes
  // granted in the cycle now ending and before the reads of the next.
  task automatic bd_step();
    if (bd == null) begin
      crw_log::fail("backdoor", -1, 0, "-", 0, "a build with the TCM backdoor", "none");
      return;
    end
    if ($realtime == edge_time) #0.5;
  endtask

  function bit [38:0] bd_read_cw(bit [31:0] addr);
    if (bd == null) return 0;
    return bd.read_row(addr[4:2], addr[16:5]);
  endfunction

  function int bd_kind(bit [31:0] addr);
    return crw_ecc_code::kind(crw_ecc_code::syndrome(bd_read_cw(addr)));
  endfunction

  task automatic bd_write_cw(bit [31:0] addr, bit [38:0] cw);
    bd_step();
    if (bd == null) return;
    bd.write_row(addr[4:2], addr[16:5], cw);
    model.bd_write(addr, cw, crw_log::now);
  endtask

  task automatic bd_write_word(bit [31:0] addr, bit [31:0] data);
    bd_write_cw(addr, crw_ecc_code::encode(data));
  endtask

  task automatic bd_flip(bit [31:0] addr, int index);
    bd_step();
    if (bd == null) return;
    bd.flip_row(addr[4:2], addr[16:5], index);
    model.bd_flip(addr, index, crw_log::now);
  endtask

  // Whole TCM in one step, before or after reset. Random data leaves the
  // model's initial value open, as before.
  task automatic bd_preload_all(int mode);
    if (bd == null) begin
      crw_log::note("no TCM backdoor in this build, rows keep their power-up contents");
      model.ecc.filled = 0;
      return;
    end
    for (int b = 0; b < CRW_NUM_BANKS; b++) begin
      for (int r = 0; r < CRW_ROWS; r++) begin
        bit [31:0] addr = {15'd0, 12'(r), 3'(b), 2'b00};
        case (mode)
          CRW_FILL_RANDOM: bd.write_row(b, r, crw_ecc_code::encode($urandom()));
          CRW_FILL_ZERO:   bd.write_row(b, r, 39'd0);
          default:         model.ecc.on_powerup(addr, crw_ecc_code::syndrome(bd.read_row(b, r)));
        endcase
      end
    end
    model.ecc.filled = 1;
  endtask

  // Before reset ends: codewords everywhere, or the power-up rows as they are
  task automatic powerup(bit keep);
    bd_preload_all(keep ? CRW_FILL_KEEP : CRW_FILL_RANDOM);
  endtask

  // The stored row against the model: its syndrome must be one the model
  // allows now, and a correctable or clean row must hold a value a read by
  // the DMA port could return.
  function void bd_check_word(bit [31:0] addr);
    bit        exact;
    bit [38:0] cw  = bd_read_cw(addr);
    bit [6:0]  syn = crw_ecc_code::syndrome(cw);
    crw_synset set = model.ecc.state(addr, crw_log::now + 1, crw_log::now + 1, exact);
    crw_log::checks++;
    if (!set[syn])
      crw_log::fail("stored word", -1, 0, "backdoor", addr, crw_ecc_model::set_name(set),
                    $sformatf("syndrome %02h in 0x%010h", syn, cw));
  endfunction

  task automatic cycles(int n);
    repeat (n) @(vif[0].cb);
  endtask

  function bit quiet();
    return hart[0].quiet() && hart[1].quiet() && !axi.busy();
  endfunction

  task automatic wait_quiet();
    while (!quiet()) @(vif[0].cb);
  endtask
endclass
