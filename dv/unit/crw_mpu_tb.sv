// ============================================================================
// crw_mpu_tb.sv : PMP unit testbench against a reference model
// ============================================================================

// Testbench arithmetic mixes widths freely.
/* verilator lint_off WIDTH */

module crw_mpu_tb;

  localparam logic [1:0] A_OFF   = 2'd0;
  localparam logic [1:0] A_TOR   = 2'd1;
  localparam logic [1:0] A_NA4   = 2'd2;
  localparam logic [1:0] A_NAPOT = 2'd3;
  localparam bit [31:0]  TCM_END = 32'h0002_0000;

  // ================================================================ reference PMP
  class pmp_model;
    bit [7:0]  cfg  [16];
    bit [31:0] addr [16];

    function void reset();
      foreach (cfg[i]) begin
        cfg[i]  = 8'h00;
        addr[i] = 32'h0;
      end
    endfunction

    function bit cfg_locked(int i);
      return cfg[i][7];
    endfunction

    function bit addr_locked(int i);
      if (cfg[i][7]) return 1;
      if (i < 15 && cfg[i+1][7] && cfg[i+1][4:3] == A_TOR) return 1;
      return 0;
    endfunction

    function bit csr_known(bit [11:0] num);
      return (num >= 12'h3a0 && num <= 12'h3a3) || (num >= 12'h3b0 && num <= 12'h3bf);
    endfunction

    function bit [7:0] legalize(bit [7:0] b);
      b[6:5] = 2'b00;
      if (!b[0] && b[1]) b[1] = 1'b0;
      return b;
    endfunction

    function bit [31:0] csr_read(bit [11:0] num);
      if (num >= 12'h3a0 && num <= 12'h3a3) begin
        int base = (num - 12'h3a0) * 4;
        return {cfg[base+3], cfg[base+2], cfg[base+1], cfg[base]};
      end
      if (num >= 12'h3b0 && num <= 12'h3bf) return addr[num-12'h3b0];
      return 32'h0;
    endfunction

    // returns the number of byte or address writes dropped by a lock
    function int csr_write(bit [11:0] num, bit [31:0] data);
      int dropped = 0;
      if (num >= 12'h3a0 && num <= 12'h3a3) begin
        int base = (num - 12'h3a0) * 4;
        for (int k = 0; k < 4; k++)
          if (cfg_locked(base + k)) dropped++;
          else cfg[base+k] = legalize(data[k*8+:8]);
      end else if (num >= 12'h3b0 && num <= 12'h3bf) begin
        if (addr_locked(num - 12'h3b0)) dropped++;
        else addr[num-12'h3b0] = data;
      end
      return dropped;
    endfunction

    // word address in units of 4 bytes against one entry
    function bit match(int i, bit [31:0] word);
      bit [31:0] unit = word >> 2;
      case (cfg[i][4:3])
        A_TOR: begin
          bit [31:0] lo = (i == 0) ? 32'h0 : addr[i-1];
          return unit >= lo && unit < addr[i];
        end
        A_NA4: return unit == addr[i];
        A_NAPOT: begin
          int        ones = 0;
          bit [32:0] mask;
          while (ones < 32 && addr[i][ones]) ones++;
          if (ones == 32) return 1;
          mask = ~((33'd1 << (ones + 1)) - 1);
          return (unit & mask[31:0]) == (addr[i] & mask[31:0]);
        end
        default: return 0;
      endcase
    endfunction

    function int lowest_match(bit [31:0] word);
      for (int i = 0; i < 16; i++) if (match(i, word)) return i;
      return -1;
    endfunction

    function bit deny_word(bit [31:0] word, bit priv_m, bit need_r, bit need_w);
      int i;
      if (word >= TCM_END) return 1;
      i = lowest_match(word);
      if (i < 0) return !priv_m;
      if (priv_m && !cfg[i][7]) return 0;
      if (need_r && !cfg[i][0]) return 1;
      if (need_w && !cfg[i][1]) return 1;
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------- clock and reset
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  always #5 clk = ~clk;

  longint cycle;
  int     errors;
  int     max_print = 50;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= max_print) $display("ERROR: crw_mpu_tb: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------- DUT
  logic        csr_req_valid;
  logic        csr_req_write;
  logic [11:0] csr_req_addr;
  logic [31:0] csr_req_wdata;
  logic        csr_rsp_valid;
  logic [31:0] csr_rsp_rdata;
  logic        csr_rsp_error;
  logic        chk_valid_bk;
  logic        chk_priv_bk;
  logic        chk_read_bk;
  logic        chk_write_bk;
  logic        chk_two_bk;
  logic [31:0] chk_addr_bk;
  logic        chk_deny_bk;
  logic [1:0]  chk_deny_word_bk;

  crw_mpu dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .csr_req_valid   (csr_req_valid),
      .csr_req_write   (csr_req_write),
      .csr_req_addr    (csr_req_addr),
      .csr_req_wdata   (csr_req_wdata),
      .csr_rsp_valid   (csr_rsp_valid),
      .csr_rsp_rdata   (csr_rsp_rdata),
      .csr_rsp_error   (csr_rsp_error),
      .chk_valid_bk    (chk_valid_bk),
      .chk_priv_bk     (chk_priv_bk),
      .chk_read_bk     (chk_read_bk),
      .chk_write_bk    (chk_write_bk),
      .chk_two_bk      (chk_two_bk),
      .chk_addr_bk     (chk_addr_bk),
      .chk_deny_bk     (chk_deny_bk),
      .chk_deny_word_bk(chk_deny_word_bk)
  );

  // ================================================================ cycle checker
  pmp_model model = new();
  pmp_model check_model = new();

  bit        pend_write;
  bit [11:0] pend_addr;
  bit [31:0] pend_wdata;

  bit        rsp_due;
  bit        rsp_due_error;
  bit [31:0] rsp_due_rdata;
  bit [31:0] rsp_due_before;
  bit        rsp_due_write;
  bit [11:0] rsp_due_addr;

  // cover counts; each must be hit
  int n_checks;
  int n_two;
  int n_upper_only;
  int n_lower_only;
  int n_m_locked_deny;
  int n_u_nomatch;
  int n_tor_lock_drop;
  int n_cfg_lock_drop;
  int n_warl;
  int n_csr_error;
  int n_outside;
  int n_modes[4];

  // Samples the cycle that just ended, then advances the model by that
  // cycle's CSR write.
  task automatic step();
    bit        req;
    bit        req_write;
    bit [11:0] req_addr;
    bit [31:0] req_wdata;
    @(posedge clk);
    req       = csr_req_valid;
    req_write = csr_req_write;
    req_addr  = csr_req_addr;
    req_wdata = csr_req_wdata;

    if (!rst_ni) begin
      rsp_due = 0;
      return;
    end

    // CSR response of the previous cycle's request
    if (csr_rsp_valid !== rsp_due)
      fail($sformatf("csr_rsp_valid=%b, expected %b", csr_rsp_valid, rsp_due));
    else if (rsp_due) begin
      if (csr_rsp_error !== rsp_due_error)
        fail($sformatf("csr_rsp_error=%b, expected %b", csr_rsp_error, rsp_due_error));
      else if (!rsp_due_error && csr_rsp_rdata !== rsp_due_rdata)
        fail($sformatf("csr_rsp_rdata=%h, expected %h (%s %h, value before %h)", csr_rsp_rdata,
                       rsp_due_rdata, rsp_due_write ? "write" : "read", rsp_due_addr,
                       rsp_due_before));
    end

    // access check of this cycle
    if (chk_valid_bk) begin
      bit [31:0] word0 = chk_addr_bk & ~32'd3;
      bit [31:0] word1 = word0 + 32'd4;
      bit [1:0]  want;
      want[0] = check_model.deny_word(word0, chk_priv_bk, chk_read_bk, chk_write_bk);
      want[1] = chk_two_bk && check_model.deny_word(word1, chk_priv_bk, chk_read_bk, chk_write_bk);
      n_checks++;
      if (chk_two_bk) n_two++;
      if (want == 2'b10) n_upper_only++;
      if (want == 2'b01 && chk_two_bk) n_lower_only++;
      if (word0 >= TCM_END) n_outside++;
      if (want[0] && chk_priv_bk && word0 < TCM_END) n_m_locked_deny++;
      if (want[0] && !chk_priv_bk && word0 < TCM_END && check_model.lowest_match(word0) < 0) n_u_nomatch++;
      if (check_model.lowest_match(word0) >= 0) n_modes[check_model.cfg[check_model.lowest_match(word0)][4:3]]++;
      if (chk_deny_word_bk !== want || chk_deny_bk !== (|want))
        fail($sformatf("check %s addr=%h two=%0d r=%0d w=%0d: deny=%b words=%b, expected %b words=%b (entry %0d)",
                       chk_priv_bk ? "M" : "U", chk_addr_bk, chk_two_bk, chk_read_bk,
                       chk_write_bk, chk_deny_bk, chk_deny_word_bk, |want, want,
                       check_model.lowest_match(word0)));
    end

    // The check side takes a write one cycle later than the CSR side,
    // because region bounds are loaded in the cycle after a write.
    if (pend_write) void'(check_model.csr_write(pend_addr, pend_wdata));
    pend_write = req && req_write && rst_ni;
    pend_addr  = req_addr;
    pend_wdata = req_wdata;

    // CSR request of this cycle, answered in the next
    rsp_due = req;
    if (req) begin
      rsp_due_write  = req_write;
      rsp_due_addr   = req_addr;
      rsp_due_before = model.csr_read(req_addr);
      rsp_due_error = !model.csr_known(req_addr);
      if (rsp_due_error) n_csr_error++;
      rsp_due_rdata = model.csr_read(req_addr);
      if (req_write && !rsp_due_error) begin
        int dropped;
        if (req_addr >= 12'h3b0 && model.addr_locked(req_addr - 12'h3b0) &&
            !model.cfg_locked(req_addr - 12'h3b0))
          n_tor_lock_drop++;
        if (req_addr < 12'h3b0)
          for (int k = 0; k < 4; k++)
            if (!req_wdata[k*8] && req_wdata[k*8+1] &&
                !model.cfg_locked((req_addr - 12'h3a0) * 4 + k))
              n_warl++;
        dropped = model.csr_write(req_addr, req_wdata);
        if (req_addr < 12'h3b0 && dropped > 0) n_cfg_lock_drop++;
      end
    end
  endtask

  // ================================================================ stimulus
  task automatic idle();
    csr_req_valid <= 1'b0;
    chk_valid_bk  <= 1'b0;
    chk_addr_bk   <= $urandom;
    csr_req_wdata <= $urandom;
  endtask

  task automatic csr(bit write, bit [11:0] num, bit [31:0] data);
    idle();
    csr_req_valid <= 1'b1;
    csr_req_write <= write;
    csr_req_addr  <= num;
    csr_req_wdata <= data;
    step();
  endtask

  task automatic check(bit [31:0] a, bit priv_m, bit rd, bit wr, bit two);
    idle();
    chk_valid_bk <= 1'b1;
    chk_addr_bk  <= a;
    chk_priv_bk  <= priv_m;
    chk_read_bk  <= rd;
    chk_write_bk <= wr;
    chk_two_bk   <= two;
    step();
  endtask

  task automatic do_reset();
    idle();
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (4) step();
    @(negedge clk);
    rst_ni = 1'b1;
    model.reset();
    check_model.reset();
    pend_write = 0;
    rsp_due = 0;
    step();
  endtask

  // region bound near the TCM, in units of 4 bytes
  function automatic bit [31:0] random_bound();
    int pick = $urandom_range(9);
    bit [31:0] unit = $urandom_range(TCM_END / 4 + 64);
    if (pick == 0) return $urandom;
    if (pick == 1) return 32'h0;
    if (pick == 2) return TCM_END / 4 - $urandom_range(4);
    if (pick < 6) begin
      int ones = $urandom_range(14);
      unit = (unit & ~((32'd1 << (ones + 1)) - 1)) | ((32'd1 << ones) - 1);
    end
    if (pick == 6) return 32'hffff_ffff >> $urandom_range(31, 14);
    return unit;
  endfunction

  function automatic bit [7:0] random_cfg(int lock_pct);
    bit [7:0] b = 8'($urandom);
    b[7] = ($urandom_range(99) < lock_pct);
    return b;
  endfunction

  function automatic bit [11:0] random_csr_number();
    int pick = $urandom_range(19);
    if (pick < 6) return 12'h3a0 + $urandom_range(3);
    if (pick < 18) return 12'h3b0 + $urandom_range(15);
    if (pick == 18) return 12'h3a4 + $urandom_range(11);
    return 12'($urandom);
  endfunction

  // access address near a region bound, the window top or anywhere
  function automatic bit [31:0] random_access();
    int pick = $urandom_range(9);
    int i = $urandom_range(15);
    bit [31:0] a;
    if (pick < 4) a = (model.addr[i] << 2) + 32'($signed($urandom_range(16)) - 8);
    else if (pick < 5) a = TCM_END - $urandom_range(12);
    else if (pick < 6) a = TCM_END + $urandom_range(32'h00ff_ffff);
    else a = $urandom_range(TCM_END - 1);
    if (a > 32'hffff_fff0) a = 32'hffff_fff0;
    return a;
  endfunction

  task automatic random_round(int lock_pct);
    int writes = $urandom_range(40, 10);

    // configuration, with TOR bounds sometimes in rising order
    if ($urandom_range(1)) begin
      bit [31:0] bound = $urandom_range(256);
      for (int i = 0; i < 16; i++) begin
        bound += $urandom_range(TCM_END / 64);
        csr(1, 12'h3b0 + i, bound);
      end
    end
    for (int n = 0; n < writes; n++) begin
      bit [11:0] num = random_csr_number();
      bit [31:0] data;
      if (num >= 12'h3a0 && num <= 12'h3a3)
        data = {random_cfg(lock_pct), random_cfg(lock_pct), random_cfg(lock_pct),
                random_cfg(lock_pct)};
      else data = random_bound();
      csr($urandom_range(4) != 0, num, data);
    end
    for (int n = 0; n < 4; n++) csr(0, 12'h3a0 + n, 0);
    idle();
    step();

    // accesses: load, store, AMO, LR and SC permission pairs
    repeat ($urandom_range(60, 20)) begin
      int kind = $urandom_range(4);
      bit rd = (kind != 1 && kind != 4);
      bit wr = (kind == 1 || kind == 2 || kind == 4);
      check(random_access(), $urandom_range(1), rd, wr, $urandom_range(2) == 0);
      if ($urandom_range(15) == 0) begin
        idle();
        step();
      end
    end
  endtask

  // ---------------------------------------------------------------- directed
  task automatic directed();
    // TOR entry 3 locked: pmpaddr2 and pmpaddr3 and cfg3 frozen, cfg2 free
    csr(1, 12'h3b2, 32'h0000_1000);
    csr(1, 12'h3b3, 32'h0000_2000);
    csr(1, 12'h3a0, {8'h88, 8'h03, 8'h00, 8'h00});
    csr(1, 12'h3b2, 32'h0000_0800);
    csr(1, 12'h3b3, 32'h0000_3000);
    csr(1, 12'h3a0, {8'h0b, 8'h1f, 8'h00, 8'h00});
    csr(0, 12'h3b2, 0);
    csr(0, 12'h3a0, 0);
    check(32'h0000_4000, 1, 1, 0, 0);
    check(32'h0000_7ffc, 1, 0, 1, 1);
    check(32'h0000_3ffe, 0, 1, 0, 1);
    // reserved R=0 W=1
    csr(1, 12'h3a1, 32'h0e0a_1a02);
    csr(0, 12'h3a1, 0);
    // NA4 at the window top, a split word with only the upper half outside
    csr(1, 12'h3bf, (TCM_END - 4) >> 2);
    csr(1, 12'h3a3, 32'h1700_0000);
    check(TCM_END - 2, 0, 1, 0, 1);
    check(TCM_END - 6, 0, 1, 0, 1);
    // unknown numbers
    csr(1, 12'h3a4, 32'hffff_ffff);
    csr(0, 12'h3c0, 0);
    csr(1, 12'h300, 32'h1);
    idle();
    step();
  endtask

  // ================================================================ main
  initial begin
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2500;
    if (!$value$plusargs("max_print=%d", max_print)) max_print = 50;
    idle();
    csr_req_write = 0;
    csr_req_addr  = 0;
    chk_priv_bk   = 0;
    chk_read_bk   = 0;
    chk_write_bk  = 0;
    chk_two_bk    = 0;
    model.reset();
    #1 rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    step();

    // every register reads zero after reset
    for (int n = 0; n < 4; n++) csr(0, 12'h3a0 + n, 0);
    for (int n = 0; n < 16; n++) csr(0, 12'h3b0 + n, 0);

    directed();
    do_reset();

    for (int r = 0; r < rounds; r++) begin
      random_round((r % 4 == 3) ? 20 : 3);
      if ($urandom_range(7) == 0) begin
        do_reset();
        for (int n = 0; n < 4; n++) csr(0, 12'h3a0 + n, 0);
      end
    end
    idle();
    step();
    step();

    $display("crw_mpu_tb: %0d checks, %0d two-word, %0d upper only, %0d lower only, %0d outside",
             n_checks, n_two, n_upper_only, n_lower_only, n_outside);
    $display("crw_mpu_tb: matches OFF/TOR/NA4/NAPOT %0d/%0d/%0d/%0d, M locked deny %0d, U no match %0d",
             n_modes[0], n_modes[1], n_modes[2], n_modes[3], n_m_locked_deny, n_u_nomatch);
    $display("crw_mpu_tb: TOR lock drops %0d, cfg lock drops %0d, WARL %0d, CSR errors %0d",
             n_tor_lock_drop, n_cfg_lock_drop, n_warl, n_csr_error);
    if (n_upper_only == 0 || n_lower_only == 0 || n_m_locked_deny == 0 || n_u_nomatch == 0 ||
        n_tor_lock_drop == 0 || n_cfg_lock_drop == 0 || n_warl == 0 || n_csr_error == 0 ||
        n_modes[1] == 0 || n_modes[2] == 0 || n_modes[3] == 0)
      fail("a required case was never exercised");
    if (errors == 0) begin
      $display("crw_mpu_tb: PASS");
      $finish;
    end else begin
      $display("crw_mpu_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end
  end

  // cycle watchdog
  always @(posedge clk)
    if (cycle == 5_000_000) begin
      fail("watchdog: 5000000 cycles");
      $display("crw_mpu_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end

endmodule
