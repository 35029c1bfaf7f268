// ============================================================================
// crw_mpu_tb.sv : PMP and Smepmp unit testbench against a reference model
// ============================================================================

// Testbench arithmetic mixes widths freely.
/* verilator lint_off WIDTH */

// The upper-entries build also writes and reads the CSRs of entries 32 to
// 63, under its own top name so that its result is listed on its own.
`ifdef CRW_MPU_UPPER_ENTRIES
module crw_mpu_upper_tb;
  localparam string NAME  = "crw_mpu_upper_tb";
  localparam bit    UPPER = 1;
`else
module crw_mpu_tb;
  localparam string NAME  = "crw_mpu_tb";
  localparam bit    UPPER = 0;
`endif

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_csr.vh"
  `include "crw_pmp_model.svh"

  localparam int         ENTRIES          = crw_pmp_model::ENTRIES;
  localparam bit [31:0]  TCM_END          = 32'h0002_0000;
  localparam logic [1:0] A_OFF            = 2'd0;
  localparam logic [1:0] A_TOR            = 2'd1;
  localparam logic [1:0] A_NA4            = 2'd2;
  localparam logic [1:0] A_NAPOT          = 2'd3;
  localparam bit [11:0]  CFG0             = 12'h3a0;
  localparam bit [11:0]  ADDR0            = 12'h3b0;
  localparam bit [11:0]  SEC              = 12'h747;
  localparam bit [11:0]  SEC_HI           = 12'h757;
  localparam bit [11:0]  CFG_UPPER_FIRST  = 12'h3a8;
  localparam bit [11:0]  CFG_UPPER_LAST   = 12'h3af;
  localparam bit [11:0]  ADDR_UPPER_FIRST = 12'h3d0;
  localparam bit [11:0]  ADDR_UPPER_LAST  = 12'h3ef;
  localparam bit [2:0]   MML              = 3'b001;
  localparam bit [2:0]   MMWP             = 3'b010;
  localparam bit [2:0]   RLB              = 3'b100;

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
    if (errors <= max_print) $display("ERROR: %s: cycle %0d: %s", NAME, cycle, msg);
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
  crw_pmp_model model = new();
  crw_pmp_model check_model = new();

  bit        pend_write;
  bit [11:0] pend_addr;
  bit [31:0] pend_wdata;

  bit        rsp_due;
  bit        rsp_due_error;
  bit [31:0] rsp_due_rdata;
  bit        rsp_due_write;
  bit [11:0] rsp_due_addr;

  // case counts, each required at the end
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
  int n_rows[2][2][16];
  int n_mmwp_deny;
  int n_mmwp_unlocked_m;
  int n_rlb_unlock;
  int n_rlb_refused;
  int n_refused;
  int n_split31;
  int n_upper31;
  int n_entry31;
  int n_mode_write_traffic;
  int n_pair_15_16;
  int n_upper_csr;

  // cover point inputs, one cycle behind the check they describe
  logic [15:0] cov_mml_m;
  logic [15:0] cov_mml_u;
  logic        cov_mmwp_deny;
  logic        cov_split31;
  logic        cov_rlb_unlock;
  logic        cov_rlb_refused;
  logic        cov_refused;

  function automatic bit inside_window(bit [31:0] a);
    return a < TCM_END;
  endfunction

  function automatic bit deny_word(crw_pmp_model m, bit [31:0] a, bit priv, bit rd, bit wr);
    return !inside_window(a) || !m.word_allowed(a, priv, rd, wr);
  endfunction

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
    cov_mml_m       = '0;
    cov_mml_u       = '0;
    cov_mmwp_deny   = 0;
    cov_split31     = 0;
    cov_rlb_unlock  = 0;
    cov_rlb_refused = 0;
    cov_refused     = 0;

    if (!rst_ni) begin
      rsp_due = 0;
      return;
    end

    // CSR response of the previous cycle's request
    if (csr_rsp_valid !== rsp_due)
      fail($sformatf("csr_rsp_valid=%b, expected %b", csr_rsp_valid, rsp_due));
    else if (rsp_due) begin
      if (csr_rsp_error !== rsp_due_error)
        fail($sformatf("csr_rsp_error=%b, expected %b (%s 0x%03h)", csr_rsp_error, rsp_due_error,
                       rsp_due_write ? "write" : "read", rsp_due_addr));
      else if (csr_rsp_rdata !== rsp_due_rdata)
        fail($sformatf("csr_rsp_rdata=%h, expected %h (%s 0x%03h)", csr_rsp_rdata, rsp_due_rdata,
                       rsp_due_write ? "write" : "read", rsp_due_addr));
    end

    // access check of this cycle
    if (chk_valid_bk) begin
      bit [31:0] word0 = chk_addr_bk & ~32'd3;
      bit [31:0] word1 = word0 + 32'd4;
      int        hit0  = check_model.lowest_match(word0);
      int        hit1  = check_model.lowest_match(word1);
      bit [1:0]  want;
      want[0] = deny_word(check_model, word0, chk_priv_bk, chk_read_bk, chk_write_bk);
      // The upper word of an access at the top of the address space does not
      // wrap to address 0, so it is outside the window with the lower word.
      want[1] = chk_two_bk && (word0 > 32'hffff_fffb ||
                               deny_word(check_model, word1, chk_priv_bk, chk_read_bk, chk_write_bk));
      n_checks++;
      if (chk_two_bk) n_two++;
      if (want == 2'b10) n_upper_only++;
      if (want == 2'b01 && chk_two_bk) n_lower_only++;
      if (!inside_window(word0)) n_outside++;
      if (inside_window(word0)) begin
        if (want[0] && chk_priv_bk && !check_model.mml && hit0 >= 0) n_m_locked_deny++;
        if (want[0] && !chk_priv_bk && hit0 < 0) n_u_nomatch++;
        if (want[0] && chk_priv_bk && hit0 < 0 && check_model.mmwp) begin
          n_mmwp_deny++;
          cov_mmwp_deny = 1;
        end
        if (!want[0] && chk_priv_bk && hit0 >= 0 && !check_model.mml && !check_model.locked(hit0) &&
            check_model.mmwp)
          n_mmwp_unlocked_m++;
        if (hit0 >= 0) begin
          bit [1:0] a   = check_model.mode(hit0);
          bit [3:0] row = check_model.lrwx(hit0);
          bit       mml = check_model.mml;
          n_modes[a]++;
          n_rows[mml][chk_priv_bk][row]++;
        end
        if (hit0 == ENTRIES - 1) n_entry31++;
        if (hit0 >= 0 && check_model.mml) begin
          bit [3:0] row = check_model.lrwx(hit0);
          if (chk_priv_bk == CRW_PRIV_M) cov_mml_m[row] = 1;
          else cov_mml_u[row] = 1;
        end
      end
      if (chk_two_bk && word0 < TCM_END && inside_window(word1) && (hit0 == ENTRIES - 1 || hit1 == ENTRIES - 1)) begin
        n_split31++;
        cov_split31 = 1;
        if (want == 2'b10 && hit1 == ENTRIES - 1 && check_model.mml) n_upper31++;
      end
      if (chk_deny_word_bk !== want || chk_deny_bk !== (|want))
        fail($sformatf("check %s addr=%h two=%0d r=%0d w=%0d: deny=%b words=%b, expected %b words=%b (entries %0d/%0d, mseccfg %0h)",
                       chk_priv_bk ? "M" : "U", chk_addr_bk, chk_two_bk, chk_read_bk, chk_write_bk,
                       chk_deny_bk, chk_deny_word_bk, |want, want, hit0, hit1, check_model.mseccfg()));
    end

    // The check side takes a write one cycle later than the CSR side,
    // because the check in BK belongs to a request accepted a cycle earlier.
    if (pend_write) check_model.csr_write(pend_addr, pend_wdata);
    pend_write = req && req_write && rst_ni;
    pend_addr  = req_addr;
    pend_wdata = req_wdata;

    // CSR request of this cycle, answered in the next
    rsp_due = req;
    if (req) begin
      rsp_due_write = req_write;
      rsp_due_addr  = req_addr;
      rsp_due_error = !model.csr_known(req_addr);
      rsp_due_rdata = model.csr_read(req_addr);
      if (rsp_due_error) n_csr_error++;
      if (!rsp_due_error && upper_entry_csr(req_addr)) n_upper_csr++;
      if (req_write && !rsp_due_error) begin
        bit tor_below = req_addr >= ADDR0 && req_addr < ADDR0 + ENTRIES &&
                        model.addr_locked(req_addr - ADDR0) && !model.cfg_locked(req_addr - ADDR0);
        model.csr_write(req_addr, req_wdata);
        if (tor_below) n_tor_lock_drop++;
        if (req_addr < ADDR0 && model.last_lock_dropped > 0) n_cfg_lock_drop++;
        if (model.last_reserved > 0) n_warl++;
        if (model.last_refused > 0) begin
          n_refused++;
          cov_refused = 1;
        end
        if (model.last_rlb_applied > 0) begin
          n_rlb_unlock++;
          cov_rlb_unlock = 1;
        end
        if (model.last_rlb_refused) begin
          n_rlb_refused++;
          cov_rlb_refused = 1;
        end
      end
    end
  endtask

  // ================================================================ cover points
  // One statement per row, because the coverage run merges the instances of
  // a statement in a loop.
  c_mml_m_0000: cover property (@(posedge clk) cov_mml_m[4'b0000]);
  c_mml_m_0001: cover property (@(posedge clk) cov_mml_m[4'b0001]);
  c_mml_m_0010: cover property (@(posedge clk) cov_mml_m[4'b0010]);
  c_mml_m_0011: cover property (@(posedge clk) cov_mml_m[4'b0011]);
  c_mml_m_0100: cover property (@(posedge clk) cov_mml_m[4'b0100]);
  c_mml_m_0101: cover property (@(posedge clk) cov_mml_m[4'b0101]);
  c_mml_m_0110: cover property (@(posedge clk) cov_mml_m[4'b0110]);
  c_mml_m_0111: cover property (@(posedge clk) cov_mml_m[4'b0111]);
  c_mml_m_1000: cover property (@(posedge clk) cov_mml_m[4'b1000]);
  c_mml_m_1001: cover property (@(posedge clk) cov_mml_m[4'b1001]);
  c_mml_m_1010: cover property (@(posedge clk) cov_mml_m[4'b1010]);
  c_mml_m_1011: cover property (@(posedge clk) cov_mml_m[4'b1011]);
  c_mml_m_1100: cover property (@(posedge clk) cov_mml_m[4'b1100]);
  c_mml_m_1101: cover property (@(posedge clk) cov_mml_m[4'b1101]);
  c_mml_m_1110: cover property (@(posedge clk) cov_mml_m[4'b1110]);
  c_mml_m_1111: cover property (@(posedge clk) cov_mml_m[4'b1111]);

  c_mml_u_0000: cover property (@(posedge clk) cov_mml_u[4'b0000]);
  c_mml_u_0001: cover property (@(posedge clk) cov_mml_u[4'b0001]);
  c_mml_u_0010: cover property (@(posedge clk) cov_mml_u[4'b0010]);
  c_mml_u_0011: cover property (@(posedge clk) cov_mml_u[4'b0011]);
  c_mml_u_0100: cover property (@(posedge clk) cov_mml_u[4'b0100]);
  c_mml_u_0101: cover property (@(posedge clk) cov_mml_u[4'b0101]);
  c_mml_u_0110: cover property (@(posedge clk) cov_mml_u[4'b0110]);
  c_mml_u_0111: cover property (@(posedge clk) cov_mml_u[4'b0111]);
  c_mml_u_1000: cover property (@(posedge clk) cov_mml_u[4'b1000]);
  c_mml_u_1001: cover property (@(posedge clk) cov_mml_u[4'b1001]);
  c_mml_u_1010: cover property (@(posedge clk) cov_mml_u[4'b1010]);
  c_mml_u_1011: cover property (@(posedge clk) cov_mml_u[4'b1011]);
  c_mml_u_1100: cover property (@(posedge clk) cov_mml_u[4'b1100]);
  c_mml_u_1101: cover property (@(posedge clk) cov_mml_u[4'b1101]);
  c_mml_u_1110: cover property (@(posedge clk) cov_mml_u[4'b1110]);
  c_mml_u_1111: cover property (@(posedge clk) cov_mml_u[4'b1111]);

  c_mmwp_deny:   cover property (@(posedge clk) cov_mmwp_deny);
  c_rlb_unlock:  cover property (@(posedge clk) cov_rlb_unlock);
  c_rlb_refused: cover property (@(posedge clk) cov_rlb_refused);
  c_refused:     cover property (@(posedge clk) cov_refused);
  c_split31:     cover property (@(posedge clk) cov_split31);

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

  // load, store, AMO, LR and SC rights in a random mode
  task automatic random_check(bit [31:0] a, bit two);
    int kind = $urandom_range(4);
    check(a, $urandom_range(1), kind != 1 && kind != 4, kind == 1 || kind == 2 || kind == 4, two);
  endtask

  task automatic quiet_cycle();
    idle();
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

  task automatic read_back();
    for (int n = 0; n < ENTRIES / 4; n++) csr(0, CFG0 + n, 0);
    csr(0, SEC, 0);
    csr(0, SEC_HI, 0);
  endtask

  function automatic bit [31:0] napot(bit [31:0] base, int bytes);
    return (base >> 2) | ((bytes >> 3) - 1);
  endfunction

  function automatic bit [7:0] pmpcfg(bit [1:0] a, bit [3:0] lrwx);
    return {lrwx[3], 2'b00, a, lrwx[0], lrwx[1], lrwx[2]};
  endfunction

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
    if (pick == 6) return 32'hffff_ffff >> $urandom_range(31, 0);
    return unit;
  endfunction

  function automatic bit [7:0] random_cfg(int lock_pct);
    bit [7:0] b = 8'($urandom);
    b[7] = ($urandom_range(99) < lock_pct);
    return b;
  endfunction

  function automatic bit [2:0] random_modes(int mml_pct, int mmwp_pct, int rlb_pct);
    return {$urandom_range(99) < rlb_pct, $urandom_range(99) < mmwp_pct, $urandom_range(99) < mml_pct};
  endfunction

  function automatic bit [31:0] random_sec(bit [2:0] bits);
    return {29'($urandom), bits};
  endfunction

  function automatic bit upper_entry_csr(bit [11:0] num);
    return num inside {[CFG_UPPER_FIRST:CFG_UPPER_LAST], [ADDR_UPPER_FIRST:ADDR_UPPER_LAST]};
  endfunction

  // The plain build draws no CSR number of entries 32 to 63, because
  // crw_mpu_chk still expects an error response for them.
  function automatic bit [11:0] random_csr_number();
    int        pick = $urandom_range(99);
    bit [11:0] unmapped[6] = '{12'h39f, 12'h3f0, 12'h746, 12'h748, 12'h756, 12'h7bf};
    bit [11:0] num;
    if (pick < 30) return CFG0 + $urandom_range(ENTRIES / 4 - 1);
    if (pick < 85) return ADDR0 + $urandom_range(ENTRIES - 1);
    if (pick < 88) return SEC;
    if (pick < 90) return SEC_HI;
    if (pick < 95) return unmapped[$urandom_range(5)];
    if (pick < 97 && UPPER)
      return $urandom_range(1) ? $urandom_range(CFG_UPPER_LAST, CFG_UPPER_FIRST)
                               : $urandom_range(ADDR_UPPER_LAST, ADDR_UPPER_FIRST);
    do num = 12'($urandom); while (!UPPER && upper_entry_csr(num));
    return num;
  endfunction

  // access address near a region bound, a NAPOT edge, the window top or anywhere
  function automatic bit [31:0] random_access();
    int        pick = $urandom_range(11);
    int        i    = $urandom_range(ENTRIES - 1);
    bit [31:0] a;
    if (pick < 4) a = (model.paddr[i] << 2) + 32'($signed($urandom_range(16)) - 8);
    else if (pick < 6) begin
      int ones = 0;
      while (ones < 20 && model.paddr[i][ones]) ones++;
      a = ((model.paddr[i] & ~((32'd1 << (ones + 1)) - 1)) << 2) + 32'($signed($urandom_range(16)) - 8);
      if ($urandom_range(1)) a += 32'd8 << ones;
    end
    else if (pick < 7) a = TCM_END - $urandom_range(12);
    else if (pick < 8) a = TCM_END + $urandom_range(32'h00ff_ffff);
    else a = $urandom_range(TCM_END - 1);
    if (a > 32'hffff_fff0) a = 32'hffff_fff0;
    return a;
  endfunction

  task automatic random_round(int lock_pct);
    int writes = $urandom_range(60, 16);

    // RLB, if wanted, before any entry is locked
    if ($urandom_range(2) == 0) csr(1, SEC, random_sec(random_modes(40, 20, 100)));

    // configuration, with TOR bounds sometimes in rising order
    if ($urandom_range(1)) begin
      bit [31:0] bound = $urandom_range(256);
      for (int i = 0; i < ENTRIES; i++) begin
        bound += $urandom_range(TCM_END / 128);
        csr(1, ADDR0 + i, bound);
      end
    end
    for (int n = 0; n < writes; n++) begin
      bit [11:0] num = random_csr_number();
      bit [31:0] data;
      if (num >= CFG0 && num < CFG0 + ENTRIES / 4)
        data = {random_cfg(lock_pct), random_cfg(lock_pct), random_cfg(lock_pct), random_cfg(lock_pct)};
      else if (num == SEC) data = random_sec(random_modes(15, 10, 30));
      else data = random_bound();
      csr($urandom_range(4) != 0, num, data);
    end
    read_back();
    quiet_cycle();

    // traffic, with mode bits and entries written between checks
    repeat ($urandom_range(80, 20)) begin
      random_check(random_access(), $urandom_range(2) == 0);
      case ($urandom_range(40))
        0: begin
          csr(1, SEC, random_sec(random_modes(50, 30, 30)));
          n_mode_write_traffic++;
        end
        1: csr(1, CFG0 + $urandom_range(ENTRIES / 4 - 1),
               {random_cfg(lock_pct), random_cfg(lock_pct), random_cfg(lock_pct), random_cfg(lock_pct)});
        2: csr(1, ADDR0 + $urandom_range(ENTRIES - 1), random_bound());
        3: quiet_cycle();
        default: ;
      endcase
    end
  endtask

  // ================================================================ directed
  // TOR entry 3 locked freezes pmpaddr2 and pmpaddr3 and cfg3 but not cfg2,
  // the reserved form, the window top, unmapped numbers
  task automatic directed_plain();
    csr(1, ADDR0 + 2, 32'h0000_1000);
    csr(1, ADDR0 + 3, 32'h0000_2000);
    csr(1, CFG0, {8'h88, 8'h03, 8'h00, 8'h00});
    csr(1, ADDR0 + 2, 32'h0000_0800);
    csr(1, ADDR0 + 3, 32'h0000_3000);
    csr(1, CFG0, {8'h0b, 8'h1f, 8'h00, 8'h00});
    csr(0, ADDR0 + 2, 0);
    csr(0, CFG0, 0);
    check(32'h0000_4000, 1, 1, 0, 0);
    check(32'h0000_7ffc, 1, 0, 1, 1);
    check(32'h0000_3ffe, 0, 1, 0, 1);
    csr(1, CFG0 + 1, 32'h0e0a_1a02);
    csr(0, CFG0 + 1, 0);
    csr(1, ADDR0 + ENTRIES - 1, (TCM_END - 4) >> 2);
    csr(1, CFG0 + ENTRIES / 4 - 1, 32'h1700_0000);
    check(TCM_END - 2, 0, 1, 0, 1);
    check(TCM_END - 6, 0, 1, 0, 1);
    csr(1, 12'h3f0, 32'hffff_ffff);
    csr(0, 12'h39f, 0);
    csr(1, 12'h300, 32'h1);
    csr(1, SEC_HI, 32'hffff_ffff);
    csr(0, SEC_HI, 0);
    quiet_cycle();
  endtask

  // Locked TOR entry 31 and its neighbour 30, first under RLB and then
  // with RLB cleared and refused
  task automatic directed_rlb();
    csr(1, SEC, RLB);
    csr(1, ADDR0 + 30, 32'h0000_4000 >> 2);
    csr(1, ADDR0 + 31, 32'h0000_4100 >> 2);
    csr(1, CFG0 + 7, {pmpcfg(A_TOR, 4'b1110), 24'h0});
    csr(1, ADDR0 + 30, 32'h0000_4040 >> 2);
    csr(1, ADDR0 + 31, 32'h0000_4140 >> 2);
    csr(1, CFG0 + 7, {pmpcfg(A_TOR, 4'b1100), 24'h0});
    csr(1, SEC, 0);
    csr(1, SEC, RLB);
    csr(1, ADDR0 + 30, 32'h0000_4000 >> 2);
    csr(1, ADDR0 + 31, 32'h0000_4100 >> 2);
    csr(1, CFG0 + 7, {pmpcfg(A_TOR, 4'b1110), 24'h0});
    read_back();
    csr(0, ADDR0 + 30, 0);
    csr(0, ADDR0 + 31, 0);
    for (int k = 0; k < 16; k++) random_check(32'h0000_4000 + 4 * $urandom_range(90) - 8, $urandom_range(1));
    quiet_cycle();
  endtask

  // Under MML without RLB the executable locked byte of entry 28 is refused
  // while entries 29 to 31 take theirs
  task automatic directed_refused();
    bit [3:0] refused[4] = '{4'b1001, 4'b1010, 4'b1011, 4'b1101};
    csr(1, SEC, MML);
    foreach (refused[k]) begin
      csr(1, CFG0 + 7, {pmpcfg(A_NA4, 4'b0110), pmpcfg(A_NAPOT, 4'b0010), pmpcfg(A_TOR, 4'b1111),
                        pmpcfg(A_NAPOT, refused[k])});
      csr(0, CFG0 + 7, 0);
    end
    csr(1, SEC, RLB);
    csr(1, CFG0 + 6, {pmpcfg(A_OFF, 4'b1001), 24'h0});
    csr(0, CFG0 + 6, 0);
    csr(0, SEC, 0);
    quiet_cycle();
  endtask

  // Entry 31 alone covers the upper word of a split access over a bank and
  // a region boundary and denies it, entry 30 allows the lower word
  task automatic directed_split31(bit use_napot, bit [2:0] modes);
    bit [31:0] edge_addr = 32'h0000_6000 + 32'h100 * $urandom_range(8);
    csr(1, SEC, modes);
    if (use_napot) begin
      csr(1, ADDR0 + 30, napot(edge_addr - 32'h100, 256));
      csr(1, ADDR0 + 31, napot(edge_addr, 256));
      csr(1, CFG0 + 7, {pmpcfg(A_NAPOT, 4'b1000), pmpcfg(A_NAPOT, 4'b0011), 16'h0});
    end else begin
      csr(1, ADDR0 + 29, (edge_addr - 32'h100) >> 2);
      csr(1, ADDR0 + 30, edge_addr >> 2);
      csr(1, ADDR0 + 31, (edge_addr + 32'h100) >> 2);
      csr(1, CFG0 + 7, {pmpcfg(A_TOR, 4'b0000), pmpcfg(A_TOR, 4'b0011), 16'h0});
    end
    for (int off = 1; off < 8; off++) begin
      check(edge_addr - off, CRW_PRIV_M, 1, 0, 1);
      check(edge_addr - off, CRW_PRIV_U, 0, 1, 1);
      check(edge_addr - off, CRW_PRIV_M, 1, 1, 1);
      check(edge_addr - off, CRW_PRIV_U, 1, 0, 1);
    end
    quiet_cycle();
  endtask

  // M-mode accesses with no match under MMWP, with MML clear and set
  task automatic directed_mmwp();
    csr(1, ADDR0 + 5, napot(32'h0000_8000, 1024));
    csr(1, CFG0 + 1, {16'h0, pmpcfg(A_NAPOT, 4'b0011), 8'h0});
    csr(1, SEC, MMWP);
    for (int k = 0; k < 8; k++) begin
      check(32'h0000_7ff8 + 4 * k, CRW_PRIV_M, 1, 0, 1);
      check(32'h0000_1000 + 4 * k, CRW_PRIV_M, 0, 1, 0);
    end
    csr(1, SEC, MML);
    for (int k = 0; k < 8; k++) check(32'h0000_7ff8 + 4 * k, CRW_PRIV_M, 1, 1, 1);
    quiet_cycle();
  endtask

  // Pairs of entries over one NAPOT region with random rows, paired as
  // (0, 1) to (30, 31) or as (1, 2) to (29, 30), so that the lower entry of
  // each pair decides, entries 15 and 16 included
  task automatic directed_overlap(bit [2:0] modes, bit shifted);
    int pairs_15_16 = 0;
    csr(1, SEC, RLB | modes);
    for (int e = 0; e < ENTRIES; e++)
      csr(1, ADDR0 + e, napot(32'h0000_a000 + 32'h100 * ((e + shifted) / 2), 256));
    for (int n = 0; n < ENTRIES / 4; n++)
      csr(1, CFG0 + n, {pmpcfg(A_NAPOT, 4'($urandom)), pmpcfg(A_NAPOT, 4'($urandom)),
                        pmpcfg(A_NAPOT, 4'($urandom)), pmpcfg(A_NAPOT, 4'($urandom))});
    read_back();
    quiet_cycle();
    for (int k = 0; k < 200; k++) begin
      bit [31:0] a = 32'h0000_a000 + $urandom_range(32'h1100) - 4;
      random_check(a, $urandom_range(1));
      if (check_model.lowest_match(a & ~32'd3) == 15) n_pair_15_16++;
    end
    quiet_cycle();
  endtask

  // NAPOT and TOR bounds at and beyond the window and the 34-bit space: all
  // ones, the window itself, regions above 4 GiB and TOR tops past 2^32 bytes
  task automatic directed_wide(bit [2:0] modes);
    bit [31:0] napots[10] = '{32'hffff_ffff, 32'h7fff_ffff, 32'h3fff_ffff, 32'hbfff_ffff, 32'h1fff_ffff,
                              32'h0000_7fff, 32'h0000_3fff, 32'h0000_1fff, 32'h4000_0fff, 32'h8000_3fff};
    bit [31:0] tors[6]    = '{32'hffff_ffff, 32'h4000_0000, 32'h3fff_ffff, 32'h0000_8000, 32'h0000_7fff,
                              32'h8000_0000};
    csr(1, SEC, modes);
    foreach (napots[n]) begin
      csr(1, ADDR0 + ENTRIES - 1, napots[n]);
      csr(1, CFG0 + ENTRIES / 4 - 1, {pmpcfg(A_NAPOT, 4'b0011), 24'h0});
      quiet_cycle();
      for (int k = 0; k < 12; k++) random_check($urandom_range(TCM_END + 16) - 8, $urandom_range(1));
      random_check(TCM_END - 2, 1);
    end
    foreach (tors[n]) begin
      csr(1, ADDR0 + ENTRIES - 2, (n % 2) ? 32'h0000_4000 : 32'h0);
      csr(1, ADDR0 + ENTRIES - 1, tors[n]);
      csr(1, CFG0 + ENTRIES / 4 - 1, {pmpcfg(A_TOR, 4'b0110), 24'h0});
      quiet_cycle();
      for (int k = 0; k < 12; k++) random_check($urandom_range(TCM_END + 16) - 8, $urandom_range(1));
    end
    quiet_cycle();
  endtask

  // All-ones writes to the first and last CSRs of entries 32 to 63 between
  // checks of entries 0, 16 and 31, which these writes would change if they
  // reached pmpcfg0, pmpcfg7, pmpaddr0, pmpaddr16 or pmpaddr31
  task automatic directed_upper(bit [2:0] modes);
    bit [11:0] numbers[4] = '{CFG_UPPER_FIRST, CFG_UPPER_LAST, ADDR_UPPER_FIRST, ADDR_UPPER_LAST};
    csr(1, SEC, modes);
    csr(1, ADDR0, napot(32'h0000_3000, 256));
    csr(1, ADDR0 + 16, napot(32'h0000_3100, 256));
    csr(1, ADDR0 + 31, napot(32'h0000_3200, 256));
    csr(1, CFG0, {24'h0, pmpcfg(A_NAPOT, 4'b0100)});
    csr(1, CFG0 + 4, {24'h0, pmpcfg(A_NAPOT, 4'b0110)});
    csr(1, CFG0 + 7, {pmpcfg(A_NAPOT, 4'b0000), 24'h0});
    for (int pass = 0; pass < 2; pass++) begin
      quiet_cycle();
      for (int k = 0; k < 40; k++) random_check(32'h0000_2ff0 + 4 * $urandom_range(200), $urandom_range(1));
      if (pass == 0)
        foreach (numbers[n]) begin
          csr(1, numbers[n], 32'hffff_ffff);
          csr(0, numbers[n], 0);
        end
    end
    read_back();
    for (int n = 0; n < ENTRIES; n++) csr(0, ADDR0 + n, 0);
    quiet_cycle();
  endtask

  // ================================================================ second reading of the rules
  // Rights under MML from the rule descriptions of the Smepmp text, as
  // opposed to the truth table of the model, compared for every row once.
  function automatic bit [1:0] rule_rights(bit [3:0] lrwx, bit priv);
    bit l = lrwx[3];
    bit r = lrwx[2];
    bit w = lrwx[1];
    bit x = lrwx[0];
    if (lrwx == 4'b1111) return 2'b10;
    if (!r && w) begin
      if (!l) return (priv == CRW_PRIV_M) ? 2'b11 : {1'b1, x};
      return (priv == CRW_PRIV_M) ? {x, 1'b0} : 2'b00;
    end
    if (l) return (priv == CRW_PRIV_M) ? {r, w} : 2'b00;
    return (priv == CRW_PRIV_M) ? 2'b00 : {r, w};
  endfunction

  task automatic compare_readings();
    crw_pmp_model probe = new();
    probe.reset();
    probe.mml = 1;
    for (int row = 0; row < 16; row++) begin
      probe.cfg[0] = pmpcfg(A_NA4, row);
      for (int priv = 0; priv < 2; priv++)
        if (probe.rights(0, priv) !== rule_rights(row, priv))
          fail($sformatf("model and rule text disagree for L R W X %04b in %s mode: %b against %b", row,
                         priv ? "M" : "U", probe.rights(0, priv), rule_rights(row, priv)));
    end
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
    check_model.reset();
    compare_readings();
    #1 rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    step();

    // every register reads zero after reset
    read_back();
    for (int n = 0; n < ENTRIES; n++) csr(0, ADDR0 + n, 0);

    directed_plain();
    do_reset();
    if (UPPER)
      for (int k = 0; k < 4; k++) begin
        directed_upper(3'(k));
        do_reset();
      end
    directed_rlb();
    do_reset();
    directed_refused();
    do_reset();
    for (int k = 0; k < 4; k++) begin
      directed_split31(k[0], k[1] ? (MML | MMWP) : MML);
      do_reset();
    end
    directed_mmwp();
    do_reset();
    for (int k = 0; k < 8; k++) begin
      directed_overlap(3'(k % 4), k / 4);
      do_reset();
    end
    for (int k = 0; k < 4; k++) begin
      directed_wide(3'(k));
      do_reset();
    end

    for (int r = 0; r < rounds; r++) begin
      random_round((r % 4 == 3) ? 20 : 3);
      if ($urandom_range(2) == 0) do_reset();
    end
    quiet_cycle();
    step();

    $display("%s: %0d checks, %0d two-word, %0d upper only, %0d lower only, %0d outside", NAME,
             n_checks, n_two, n_upper_only, n_lower_only, n_outside);
    $display("%s: matches OFF/TOR/NA4/NAPOT %0d/%0d/%0d/%0d, M locked deny %0d, U no match %0d", NAME,
             n_modes[0], n_modes[1], n_modes[2], n_modes[3], n_m_locked_deny, n_u_nomatch);
    $display("%s: TOR lock drops %0d, cfg lock drops %0d, WARL %0d, CSR errors %0d", NAME,
             n_tor_lock_drop, n_cfg_lock_drop, n_warl, n_csr_error);
    $display("%s: MMWP denials %0d, MMWP with unlocked M match %0d, mode writes in traffic %0d", NAME,
             n_mmwp_deny, n_mmwp_unlocked_m, n_mode_write_traffic);
    $display("%s: RLB writes to locked %0d, RLB set refused %0d, refused pmpcfg writes %0d", NAME,
             n_rlb_unlock, n_rlb_refused, n_refused);
    $display("%s: entry 31 decides %0d checks, %0d split, %0d upper word alone denied under MML", NAME,
             n_entry31, n_split31, n_upper31);
    $display("%s: entry 15 decides over entry 16 in %0d checks", NAME, n_pair_15_16);
    if (UPPER) $display("%s: %0d requests to CSRs of entries 32 to 63", NAME, n_upper_csr);
    if (n_upper_only == 0 || n_lower_only == 0 || n_m_locked_deny == 0 || n_u_nomatch == 0 ||
        n_tor_lock_drop == 0 || n_cfg_lock_drop == 0 || n_warl == 0 || n_csr_error == 0 ||
        n_modes[1] == 0 || n_modes[2] == 0 || n_modes[3] == 0 || n_mmwp_deny == 0 ||
        n_mmwp_unlocked_m == 0 || n_rlb_unlock == 0 || n_rlb_refused == 0 || n_refused == 0 ||
        n_split31 == 0 || n_upper31 == 0 || n_mode_write_traffic == 0 || n_pair_15_16 == 0 ||
        (UPPER && n_upper_csr == 0))
      fail("a required case was never exercised");
    for (int mml = 0; mml < 2; mml++)
      for (int priv = 0; priv < 2; priv++)
        for (int row = 0; row < 16; row++)
          // R = 0, W = 1 cannot be stored while MML is clear
          if (n_rows[mml][priv][row] == 0 && (mml || row[2:1] != 2'b01))
            fail($sformatf("no check decided by L R W X %04b in %s mode with MML %0d", row,
                           priv ? "M" : "U", mml));
    if (errors == 0) begin
      $display("%s: PASS", NAME);
      $finish;
    end else begin
      $display("%s: FAIL (%0d errors)", NAME, errors);
      $fatal(1);
    end
  end

  // cycle watchdog
  always @(posedge clk)
    if (cycle == 5_000_000) begin
      fail("watchdog: 5000000 cycles");
      $display("%s: FAIL (%0d errors)", NAME, errors);
      $fatal(1);
    end

endmodule
