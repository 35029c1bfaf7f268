// ============================================================================
// crw_ecc_tb.sv : ECC unit testbench against a register model
// ============================================================================

// Testbench arithmetic mixes widths freely.
/* verilator lint_off WIDTH */

module crw_ecc_tb;

  localparam int          BANKS    = 8;
  localparam int          HARTS    = 2;
  localparam int          ROWS     = 4096;
  localparam int          CW_BITS  = 39;
  localparam logic [11:0] CSR_CTL   = 12'h7c0;
  localparam logic [11:0] CSR_SCRUB = 12'h7c1;
  localparam logic [11:0] CSR_REC   = 12'h7c2;
  localparam logic [11:0] CSR_ADDR  = 12'h7c3;
  localparam logic [11:0] CSR_CNT   = 12'h7c4;
  localparam logic [11:0] CSR_INJ   = 12'h7c5;

  // ================================================================ cases to reach
  typedef enum int {
    K_SAME_WRITE,
    K_SAME_INIT,
    K_CE_SATURATE,
    K_UE_SATURATE,
    K_WRITE_AND_COUNT,
    K_SEVERAL_ERRORS,
    K_UE_OVER_CE_SAME,
    K_OVERFLOW,
    K_REPLACE,
    K_CLEAR_AND_ERROR,
    K_IRQ_CE,
    K_IRQ_UE,
    K_INJ_APPLIED,
    K_INJ_WRITE_SAME,
    K_INJ_BOTH_HARTS,
    K_INJ_TWO_BITS,
    K_INJ_ONE_OF_TWO,
    K_INJ_NONE,
    K_SCRUB_READ,
    K_SCRUB_BLOCKED,
    K_SCRUB_WRAP,
    K_PASS,
    K_PASS_SATURATE,
    K_WRAP_AT_PASS,
    K_SCRUB_OFF_PENDING,
    K_INIT_DONE,
    K_INIT_IGNORED,
    K_INIT_LAST_IGNORED,
    K_RESET_IN_INIT,
    K_CSR_ERROR,
    K_NUM
  } case_e;

  // ================================================================ reference model
  // Registers as the ECC register table gives them. Scrub pacing follows
  // the specification: the interval counter runs while SCRUB is set and no
  // initialization runs and clears while SCRUB is clear, every bank is made
  // due when it reaches INTERVAL, and a due flag drops when SCRUB is cleared
  // or an initialization starts.
  class ecc_model;
    bit        scrub_en;
    bit        ceie;
    bit        ueie;
    bit        init_running;
    int        init_position;
    bit [15:0] interval;
    bit [15:0] passes;
    bit        rec_valid;
    bit        rec_ue;
    bit        rec_ovf;
    bit [1:0]  rec_agent;
    bit [6:0]  rec_syndrome;
    bit [16:0] rec_addr;
    bit [15:0] ce_count;
    bit [15:0] ue_count;
    bit [5:0]  inj_a        [HARTS];
    bit [5:0]  inj_b        [HARTS];
    bit        double_field [HARTS];
    bit        inj_done     [HARTS];
    bit        inj_arm      [HARTS];
    int        ivl_count;
    bit        due          [BANKS];
    bit        wrapped      [BANKS];
    int        pointer      [BANKS];
    bit        irq;
    int        hits         [K_NUM];

    function void reset();
      scrub_en      = 0;
      ceie          = 0;
      ueie          = 0;
      init_running  = 0;
      init_position = 0;
      interval      = 16'h03ff;
      passes        = 0;
      clear_record();
      ce_count      = 0;
      ue_count      = 0;
      for (int h = 0; h < HARTS; h++) begin
        inj_a[h]        = 0;
        inj_b[h]        = 0;
        double_field[h] = 0;
        inj_done[h]     = 0;
        inj_arm[h]      = 0;
      end
      ivl_count = 0;
      for (int b = 0; b < BANKS; b++) begin
        due[b]     = 0;
        wrapped[b] = 0;
        pointer[b] = 0;
      end
      irq = 0;
    endfunction

    function void clear_record();
      rec_valid    = 0;
      rec_ue       = 0;
      rec_ovf      = 0;
      rec_agent    = 0;
      rec_syndrome = 0;
      rec_addr     = 0;
    endfunction

    function bit known(bit [11:0] num);
      return num >= CSR_CTL && num <= CSR_INJ;
    endfunction

    function bit [31:0] read(int h, bit [11:0] num);
      bit [31:0] v = 0;
      case (num)
        CSR_CTL: begin
          v[0]  = scrub_en;
          v[1]  = ceie;
          v[2]  = ueie;
          v[31] = init_running;
        end
        CSR_SCRUB: v = {passes, interval};
        CSR_REC: begin
          v[0]    = rec_valid;
          v[1]    = rec_ue;
          v[2]    = rec_ovf;
          v[4:3]  = rec_agent;
          v[14:8] = rec_syndrome;
        end
        CSR_ADDR: v[16:0] = rec_addr;
        CSR_CNT:  v = {ue_count, ce_count};
        CSR_INJ: begin
          v[5:0]  = inj_a[h];
          v[13:8] = inj_b[h];
          v[16]   = double_field[h];
          v[30]   = inj_done[h];
          v[31]   = inj_arm[h];
        end
        default: v = 0;
      endcase
      return v;
    endfunction

    // bit A, plus bit B with DOUBLE; numbers above 38 flip nothing
    function bit [CW_BITS-1:0] flip(int h);
      bit [CW_BITS-1:0] m = 0;
      if (inj_a[h] < CW_BITS) m[inj_a[h]] = 1;
      if (double_field[h] && inj_b[h] < CW_BITS) m[inj_b[h]] = 1;
      return m;
    endfunction

    function bit two_bits(int h);
      return $countones(flip(h)) == 2;
    endfunction

    function bit [15:0] add_sat(bit [15:0] a, int n);
      int s = a + n;
      return (s > 16'hffff) ? 16'hffff : s[15:0];
    endfunction

    // One clock cycle: CSR requests of both harts, error events, scrub
    // acknowledges and injection uses, all presented in that cycle.
    function void advance(bit [1:0] valid, bit [1:0] write, bit [11:0] addr[HARTS],
                          bit [31:0] wdata[HARTS], bit [BANKS-1:0] ce, bit [BANKS-1:0] ue,
                          bit [6:0] syndrome[BANKS], bit [11:0] row[BANKS],
                          bit [1:0] agent[BANKS], bit [BANKS-1:0] ack, bit [1:0] used);
      bit        was_valid    = rec_valid;
      bit        was_ue       = rec_ue;
      bit        was_ceie     = ceie;
      bit        was_ueie     = ueie;
      bit        was_scrub    = scrub_en;
      bit        was_busy     = init_running;
      bit [15:0] was_interval = interval;
      int        was_row      = init_position;
      bit        cleared      = 0;
      bit        tick         = 0;
      bit        all_wrapped;
      bit        write_count  = 0;
      int        pick         = -1;
      int        found        = 0;
      int        ce_found     = 0;
      int        ue_found     = 0;
      int        applied      = 0;

      // initialization in progress
      if (was_busy) begin
        if (init_position == ROWS - 1) begin
          init_running  = 0;
          init_position = 0;
          hits[K_INIT_DONE]++;
        end else begin
          init_position++;
        end
      end

      // injection applied this cycle, before a write of eccinj
      for (int h = 0; h < HARTS; h++) begin
        if (used[h] && inj_arm[h]) begin
          inj_arm[h]  = 0;
          inj_done[h] = 1;
          applied++;
          hits[K_INJ_APPLIED]++;
          if (two_bits(h)) hits[K_INJ_TWO_BITS]++;
          else if (flip(h) == 0) hits[K_INJ_NONE]++;
          else if (double_field[h]) hits[K_INJ_ONE_OF_TWO]++;
          if (valid[h] && write[h] && addr[h] == CSR_INJ) hits[K_INJ_WRITE_SAME]++;
        end
      end
      if (applied == HARTS) hits[K_INJ_BOTH_HARTS]++;

      // CSR writes, hart 0 first
      for (int h = 0; h < HARTS; h++) begin
        if (!(valid[h] && write[h])) continue;
        case (addr[h])
          CSR_CTL: begin
            scrub_en = wdata[h][0];
            ceie     = wdata[h][1];
            ueie     = wdata[h][2];
            if (wdata[h][31]) begin
              if (init_running || was_busy) begin
                hits[K_INIT_IGNORED]++;
                if (was_busy && was_row == ROWS - 1) hits[K_INIT_LAST_IGNORED]++;
              end else begin
                init_running  = 1;
                init_position = 0;
              end
            end
          end
          CSR_SCRUB: interval = wdata[h][15:0];
          CSR_REC: begin
            if (wdata[h][0]) begin
              clear_record();
              cleared = 1;
            end
          end
          CSR_CNT: begin
            ce_count    = wdata[h][15:0];
            ue_count    = wdata[h][31:16];
            write_count = 1;
          end
          CSR_INJ: begin
            inj_a[h]      = wdata[h][5:0];
            inj_b[h]      = wdata[h][13:8];
            double_field[h] = wdata[h][16];
            inj_done[h]   = 0;
            inj_arm[h]    = wdata[h][31];
          end
          default: ;
        endcase
      end
      if (&valid && &write && addr[0] == addr[1] && known(addr[0]) && addr[0] != CSR_ADDR) begin
        hits[K_SAME_WRITE]++;
        if (addr[0] == CSR_CTL && wdata[0][31] && wdata[1][31]) hits[K_SAME_INIT]++;
      end

      // errors: the UE of the lowest bank, else the CE of the lowest bank
      for (int b = 0; b < BANKS; b++) begin
        if (ue[b]) begin
          ue_found++;
          if (pick < 0 || !ue[pick]) pick = b;
        end else if (ce[b]) begin
          ce_found++;
          if (pick < 0) pick = b;
        end
      end
      found = ce_found + ue_found;
      if (found > 1) hits[K_SEVERAL_ERRORS]++;
      if (found > 1 && ue_found > 0 && ce[pick] == 0) begin
        for (int b = 0; b < pick; b++) if (ce[b]) hits[K_UE_OVER_CE_SAME]++;
      end
      if (found > 0 && cleared) hits[K_CLEAR_AND_ERROR]++;
      if (found > 0) begin
        if (!rec_valid) begin
          take(pick, ue[pick], syndrome, row, agent);
          if (found > 1) rec_ovf = 1;
        end else begin
          rec_ovf = 1;
          hits[K_OVERFLOW]++;
          if (!rec_ue && ue[pick]) begin
            take(pick, 1, syndrome, row, agent);
            hits[K_REPLACE]++;
          end
        end
      end

      // counters: the write first, then the counts
      if (write_count && found > 0) hits[K_WRITE_AND_COUNT]++;
      if (ce_found > 0 && int'(ce_count) + ce_found > 16'hffff) hits[K_CE_SATURATE]++;
      if (ue_found > 0 && int'(ue_count) + ue_found > 16'hffff) hits[K_UE_SATURATE]++;
      ce_count = add_sat(ce_count, ce_found);
      ue_count = add_sat(ue_count, ue_found);

      // scrubber
      if (was_scrub && !was_busy) begin
        if (ivl_count >= was_interval) begin
          tick      = 1;
          ivl_count = 0;
        end else begin
          ivl_count++;
        end
      end else if (!was_scrub) begin
        ivl_count = 0;
      end
      // a pass counts in the cycle after the last bank wrapped
      all_wrapped = 1;
      for (int b = 0; b < BANKS; b++) all_wrapped &= wrapped[b];
      if (all_wrapped) begin
        hits[K_PASS]++;
        if (passes == 16'hffff) hits[K_PASS_SATURATE]++;
        if (passes != 16'hffff) passes++;
        for (int b = 0; b < BANKS; b++) wrapped[b] = 0;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (due[b] && ack[b]) begin
          hits[K_SCRUB_READ]++;
          if (pointer[b] == ROWS - 1) begin
            wrapped[b] = 1;
            hits[K_SCRUB_WRAP]++;
          end
          pointer[b] = (pointer[b] + 1) % ROWS;
          due[b]     = 0;
        end else if (due[b] && tick) begin
          hits[K_SCRUB_BLOCKED]++;
        end
        if (tick) due[b] = 1;
      end
      if (!scrub_en || init_running) begin
        for (int b = 0; b < BANKS; b++) begin
          if (due[b] && !scrub_en) hits[K_SCRUB_OFF_PENDING]++;
          due[b] = 0;
        end
      end

      // interrupt register, from the record and enables of this cycle
      irq = was_valid && (was_ue ? was_ueie : was_ceie);
      if (irq && was_ue) hits[K_IRQ_UE]++;
      if (irq && !was_ue) hits[K_IRQ_CE]++;
    endfunction

    function void take(int b, bit is_ue, bit [6:0] syndrome[BANKS], bit [11:0] row[BANKS],
                       bit [1:0] agent[BANKS]);
      rec_valid    = 1;
      rec_ue       = is_ue;
      rec_agent    = agent[b];
      rec_syndrome = syndrome[b];
      rec_addr     = {row[b], b[2:0], 2'b00};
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
    if (errors <= max_print) $display("ERROR: crw_ecc_tb: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------- DUT
  logic [1:0]        req_valid;
  logic [1:0]        req_write;
  logic [11:0]       req_addr   [HARTS];
  logic [31:0]       req_wdata  [HARTS];
  logic              csr0_rsp_valid;
  logic [31:0]       csr0_rsp_rdata;
  logic              csr0_rsp_error;
  logic              csr1_rsp_valid;
  logic [31:0]       csr1_rsp_rdata;
  logic              csr1_rsp_error;
  logic [BANKS-1:0]  err_ce;
  logic [BANKS-1:0]  err_ue;
  logic [6:0]        err_syn    [BANKS];
  logic [11:0]       err_row_of [BANKS];
  logic [1:0]        err_agt    [BANKS];
  logic [55:0]       err_syndrome;
  logic [95:0]       err_row;
  logic [15:0]       err_agent;
  logic [BANKS-1:0]  scrub_req;
  logic [95:0]       scrub_row;
  logic [BANKS-1:0]  scrub_ack;
  logic [BANKS-1:0]  bank_idle;
  logic              init_busy;
  logic [11:0]       init_row;
  logic [1:0]        inj_armed;
  logic [77:0]       inj_flip;
  logic [1:0]        inj_double;
  logic [1:0]        inj_used;
  logic [1:0]        inj_want;
  logic              ecc_irq;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      err_syndrome[b*7+:7] = err_syn[b];
      err_row[b*12+:12]    = err_row_of[b];
      err_agent[b*2+:2]    = err_agt[b];
    end
  end

  // A bank acknowledges a due scrub read in a cycle in which it grants
  // nothing and no initialization runs, and the crossbar uses an injection
  // only while it is armed.
  assign scrub_ack = scrub_req & bank_idle & ~{BANKS{init_busy}};
  assign inj_used  = inj_armed & inj_want;

  crw_ecc dut (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .csr0_req_valid(req_valid[0]),
      .csr0_req_write(req_write[0]),
      .csr0_req_addr (req_addr[0]),
      .csr0_req_wdata(req_wdata[0]),
      .csr0_rsp_valid(csr0_rsp_valid),
      .csr0_rsp_rdata(csr0_rsp_rdata),
      .csr0_rsp_error(csr0_rsp_error),
      .csr1_req_valid(req_valid[1]),
      .csr1_req_write(req_write[1]),
      .csr1_req_addr (req_addr[1]),
      .csr1_req_wdata(req_wdata[1]),
      .csr1_rsp_valid(csr1_rsp_valid),
      .csr1_rsp_rdata(csr1_rsp_rdata),
      .csr1_rsp_error(csr1_rsp_error),
      .err_ce        (err_ce),
      .err_ue        (err_ue),
      .err_syndrome  (err_syndrome),
      .err_row       (err_row),
      .err_agent     (err_agent),
      .scrub_req     (scrub_req),
      .scrub_row     (scrub_row),
      .scrub_ack     (scrub_ack),
      .init_busy     (init_busy),
      .init_row      (init_row),
      .inj_armed     (inj_armed),
      .inj_flip      (inj_flip),
      .inj_double    (inj_double),
      .inj_used      (inj_used),
      .ecc_irq       (ecc_irq)
  );

  // ================================================================ cycle checker
  ecc_model model = new();

  bit        rsp_due       [HARTS];
  bit        rsp_due_error [HARTS];
  bit [31:0] rsp_due_rdata [HARTS];
  bit [11:0] rsp_due_addr  [HARTS];

  // Samples the cycle that just ended: outputs against the model state of
  // that cycle, then the model advances by that cycle's inputs.
  task automatic step();
    bit [1:0]   valid;
    bit [1:0]   write;
    bit [11:0]  addr     [HARTS];
    bit [31:0]  wdata    [HARTS];
    bit [7:0]   ce;
    bit [7:0]   ue;
    bit [6:0]   syndrome [BANKS];
    bit [11:0]  row      [BANKS];
    bit [1:0]   agent    [BANKS];
    bit [7:0]   ack;
    bit [1:0]   used;
    logic       rv       [HARTS];
    logic       re       [HARTS];
    logic [31:0] rd      [HARTS];

    @(posedge clk);
    valid = req_valid;
    write = req_write;
    ce    = err_ce;
    ue    = err_ue;
    ack   = scrub_ack;
    used  = inj_used;
    for (int h = 0; h < HARTS; h++) begin
      addr[h]  = req_addr[h];
      wdata[h] = req_wdata[h];
    end
    for (int b = 0; b < BANKS; b++) begin
      syndrome[b] = err_syn[b];
      row[b]      = err_row_of[b];
      agent[b]    = err_agt[b];
    end
    rv[0] = csr0_rsp_valid;
    re[0] = csr0_rsp_error;
    rd[0] = csr0_rsp_rdata;
    rv[1] = csr1_rsp_valid;
    re[1] = csr1_rsp_error;
    rd[1] = csr1_rsp_rdata;

    if (!rst_ni) begin
      for (int h = 0; h < HARTS; h++) rsp_due[h] = 0;
      if (rv[0] !== 1'b0 || rv[1] !== 1'b0 || init_busy !== 1'b0 || scrub_req !== '0 ||
          inj_armed !== '0 || ecc_irq !== 1'b0)
        fail("outputs not cleared in reset");
      return;
    end

    // CSR responses of the previous cycle's requests
    for (int h = 0; h < HARTS; h++) begin
      if (rv[h] !== rsp_due[h]) begin
        fail($sformatf("hart %0d: csr_rsp_valid=%b, expected %b", h, rv[h], rsp_due[h]));
      end else if (rsp_due[h]) begin
        if (re[h] !== rsp_due_error[h])
          fail($sformatf("hart %0d: csr_rsp_error=%b, expected %b (number %h)", h, re[h],
                         rsp_due_error[h], rsp_due_addr[h]));
        if (rd[h] !== rsp_due_rdata[h])
          fail($sformatf("hart %0d: csr_rsp_rdata=%h, expected %h (number %h)", h, rd[h],
                         rsp_due_rdata[h], rsp_due_addr[h]));
      end else if (rd[h] !== 32'd0 || re[h] !== 1'b0) begin
        fail($sformatf("hart %0d: response data %h or error %b without a response", h, rd[h],
                       re[h]));
      end
    end

    // registered outputs of this cycle
    if (init_busy !== model.init_running)
      fail($sformatf("init_busy=%b, expected %b", init_busy, model.init_running));
    else if (model.init_running && init_row !== model.init_position)
      fail($sformatf("init_row=%0d, expected %0d", init_row, model.init_position));
    for (int b = 0; b < BANKS; b++) begin
      if (scrub_req[b] !== model.due[b])
        fail($sformatf("bank %0d: scrub_req=%b, expected %b", b, scrub_req[b], model.due[b]));
      if (scrub_row[b*12+:12] !== model.pointer[b])
        fail($sformatf("bank %0d: scrub_row=%0d, expected %0d", b, scrub_row[b*12+:12],
                       model.pointer[b]));
    end
    for (int h = 0; h < HARTS; h++) begin
      if (inj_armed[h] !== model.inj_arm[h])
        fail($sformatf("hart %0d: inj_armed=%b, expected %b", h, inj_armed[h], model.inj_arm[h]));
      if (inj_flip[h*39+:39] !== model.flip(h))
        fail($sformatf("hart %0d: inj_flip=%h, expected %h", h, inj_flip[h*39+:39],
                       model.flip(h)));
      if (inj_double[h] !== model.two_bits(h))
        fail($sformatf("hart %0d: inj_double=%b, expected %b", h, inj_double[h],
                       model.two_bits(h)));
    end
    if (ecc_irq !== model.irq) fail($sformatf("ecc_irq=%b, expected %b", ecc_irq, model.irq));

    // requests of this cycle, answered in the next
    for (int h = 0; h < HARTS; h++) begin
      rsp_due[h] = valid[h];
      if (valid[h]) begin
        rsp_due_addr[h]  = addr[h];
        rsp_due_error[h] = !model.known(addr[h]);
        rsp_due_rdata[h] = model.read(h, addr[h]);
        if (rsp_due_error[h]) model.hits[K_CSR_ERROR]++;
      end
    end

    model.advance(valid, write, addr, wdata, ce, ue, syndrome, row, agent, ack, used);
  endtask

  // ================================================================ stimulus
  // knobs of the random traffic
  int p_csr      = 30;   // per hart and cycle, percent
  int p_same     = 10;   // both harts write one register
  int p_error    = 5;    // per bank and cycle
  int p_ue       = 30;   // share of UEs among errors
  int p_idle     = 60;   // bank idle, so a due scrub read is made
  int p_use      = 20;   // armed injection used
  int p_init     = 0;    // eccctl write sets INIT
  int p_scrub_on = 50;   // eccctl write sets SCRUB
  int ivl_max    = 16;   // largest INTERVAL written

  task automatic quiet();
    for (int h = 0; h < HARTS; h++) begin
      req_valid[h] <= 1'b0;
      req_write[h] <= 1'($urandom);
      req_addr[h]  <= 12'h7c0 + $urandom_range(15);
      req_wdata[h] <= $urandom;
    end
    err_ce    <= '0;
    err_ue    <= '0;
    bank_idle <= '0;
    inj_want  <= '0;
    for (int b = 0; b < BANKS; b++) begin
      err_syn[b]    <= $urandom;
      err_row_of[b] <= $urandom;
      err_agt[b]    <= $urandom;
    end
  endtask

  function automatic bit [11:0] random_number();
    int pick = $urandom_range(99);
    if (pick < 88) return CSR_CTL + $urandom_range(5);
    if (pick < 98) return 12'h7c6 + $urandom_range(9);
    return 12'($urandom);
  endfunction

  function automatic bit [15:0] random_count_half();
    int pick = $urandom_range(9);
    if (pick < 4) return 16'hffff - $urandom_range(9);
    if (pick < 6) return 16'h0000;
    return $urandom;
  endfunction

  function automatic bit [5:0] random_bit_number();
    int pick = $urandom_range(9);
    if (pick < 6) return $urandom_range(38);
    if (pick < 8) return 6'd38 + $urandom_range(1);
    return $urandom;
  endfunction

  function automatic bit [31:0] random_wdata(bit [11:0] num);
    bit [31:0] d = $urandom;
    case (num)
      CSR_CTL: begin
        d[0]  = ($urandom_range(99) < p_scrub_on);
        d[31] = ($urandom_range(99) < p_init);
      end
      CSR_SCRUB: d[15:0] = $urandom_range(ivl_max);
      CSR_REC:   d[0] = $urandom_range(1);
      CSR_CNT:   d = {random_count_half(), random_count_half()};
      CSR_INJ: begin
        d[5:0]  = random_bit_number();
        d[13:8] = ($urandom_range(4) == 0) ? d[5:0] : random_bit_number();
        d[31]   = ($urandom_range(3) != 0);
      end
      default: ;
    endcase
    return d;
  endfunction

  task automatic random_cycle();
    quiet();
    for (int h = 0; h < HARTS; h++) begin
      if ($urandom_range(99) < p_csr) begin
        bit [11:0] num = random_number();
        req_valid[h] <= 1'b1;
        req_write[h] <= ($urandom_range(2) != 0);
        req_addr[h]  <= num;
        req_wdata[h] <= random_wdata(num);
      end
    end
    if ($urandom_range(99) < p_same) begin
      bit [11:0] num = CSR_CTL + $urandom_range(5);
      for (int h = 0; h < HARTS; h++) begin
        req_valid[h] <= 1'b1;
        req_write[h] <= 1'b1;
        req_addr[h]  <= num;
        req_wdata[h] <= random_wdata(num);
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if ($urandom_range(99) < p_error) begin
        if ($urandom_range(99) < p_ue) err_ue[b] <= 1'b1;
        else err_ce[b] <= 1'b1;
      end
    end
    bank_idle <= random_mask(p_idle);
    inj_want  <= {($urandom_range(99) < p_use), ($urandom_range(99) < p_use)};
    step();
  endtask

  function automatic bit [BANKS-1:0] random_mask(int pct);
    bit [BANKS-1:0] m;
    for (int b = 0; b < BANKS; b++) m[b] = ($urandom_range(99) < pct);
    return m;
  endfunction

  task automatic csr(int h, bit wr, bit [11:0] num, bit [31:0] data);
    quiet();
    req_valid[h] <= 1'b1;
    req_write[h] <= wr;
    req_addr[h]  <= num;
    req_wdata[h] <= data;
    step();
  endtask

  task automatic csr_both(bit [11:0] num, bit [31:0] data0, bit [31:0] data1);
    quiet();
    for (int h = 0; h < HARTS; h++) begin
      req_valid[h] <= 1'b1;
      req_write[h] <= 1'b1;
      req_addr[h]  <= num;
    end
    req_wdata[0] <= data0;
    req_wdata[1] <= data1;
    step();
  endtask

  task automatic idle(int n);
    repeat (n) begin
      quiet();
      step();
    end
  endtask

  task automatic read_all();
    for (int n = 0; n < 16; n++) begin
      quiet();
      req_valid     <= 2'b11;
      req_write     <= 2'b00;
      req_addr[0]   <= 12'h7c0 + n;
      req_addr[1]   <= 12'h7c0 + n;
      step();
    end
    idle(1);
  endtask

  // errors of one cycle: kind per bank, 0 none, 1 CE, 2 UE
  task automatic errors_at(int kind[BANKS], bit with_csr = 0, int h = 0, bit [11:0] num = 0,
                           bit [31:0] data = 0);
    quiet();
    for (int b = 0; b < BANKS; b++) begin
      err_ce[b] <= (kind[b] == 1);
      err_ue[b] <= (kind[b] == 2);
    end
    if (with_csr) begin
      req_valid[h] <= 1'b1;
      req_write[h] <= 1'b1;
      req_addr[h]  <= num;
      req_wdata[h] <= data;
    end
    step();
  endtask

  task automatic do_reset(int hold = 4);
    quiet();
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (hold) begin
      // requests during reset are ignored
      req_valid <= 2'($urandom);
      step();
    end
    quiet();
    @(negedge clk);
    rst_ni = 1'b1;
    model.reset();
    for (int h = 0; h < HARTS; h++) rsp_due[h] = 0;
  endtask

  // ---------------------------------------------------------------- directed
  task automatic directed();
    int k[BANKS];

    // same-cycle writes of each register
    csr_both(CSR_CTL, 32'h0000_0006, 32'h0000_0003);
    csr_both(CSR_SCRUB, 32'hffff_0010, 32'h0000_0022);
    csr_both(CSR_CNT, 32'h0001_0002, 32'h0003_0004);
    csr_both(CSR_INJ, 32'h8001_0203, 32'h8000_2605);
    csr_both(CSR_REC, 32'h1, 32'h0);
    read_all();

    // saturation: three CEs and two UEs over a start value near the top
    csr(0, 1, CSR_CNT, 32'hfffe_fffd);
    k = '{1, 0, 1, 2, 1, 0, 2, 0};
    errors_at(k);
    read_all();
    errors_at(k);
    read_all();

    // write and counts in one cycle, from the other hart
    k = '{0, 2, 0, 0, 0, 1, 0, 0};
    errors_at(k, 1, 1, CSR_CNT, 32'h0005_0007);
    read_all();

    // record: CE first, then a UE replaces it, then a clear with errors
    csr(0, 1, CSR_REC, 32'h1);
    csr(1, 1, CSR_CTL, 32'h0000_0006);
    k = '{0, 0, 0, 1, 0, 0, 0, 0};
    errors_at(k);
    idle(3);
    read_all();
    k = '{0, 0, 1, 0, 0, 0, 0, 2};
    errors_at(k);
    idle(2);
    read_all();
    k = '{1, 0, 0, 0, 2, 0, 2, 0};
    errors_at(k, 1, 0, CSR_REC, 32'h1);
    read_all();
    k = '{0, 1, 0, 0, 0, 0, 0, 0};
    errors_at(k, 1, 1, CSR_REC, 32'h1);
    read_all();
    csr(0, 1, CSR_REC, 32'h1);

    // injection: armed by both harts, applied, with a write in the same cycle
    csr_both(CSR_INJ, 32'h8001_0500, 32'h8001_2700);
    quiet();
    inj_want <= 2'b11;
    step();
    read_all();
    csr(0, 1, CSR_INJ, 32'h8000_0026);
    quiet();
    inj_want        <= 2'b01;
    req_valid[0]    <= 1'b1;
    req_write[0]    <= 1'b1;
    req_addr[0]     <= CSR_INJ;
    req_wdata[0]    <= 32'h8001_0a0b;
    step();
    read_all();

    // scrubbing at interval 0 with banks busy, then switched off while due
    csr(0, 1, CSR_SCRUB, 32'h0);
    csr(1, 1, CSR_CTL, 32'h1);
    repeat (40) begin
      quiet();
      bank_idle <= random_mask(30);
      step();
    end
    csr(1, 1, CSR_CTL, 32'h0);
    idle(4);
    read_all();
  endtask

  // ---------------------------------------------------------------- pass edge
  // Bank 0 wraps for the second time in the cycle after bank 7 completes
  // the pass, so that wrap must count for the next pass. Banks 1 to 7 then
  // complete that next pass while bank 0 waits.
  task automatic scrub_pass_edge();
    int passes_before;
    do_reset();
    csr(0, 1, CSR_SCRUB, 32'h0);
    csr(1, 1, CSR_CTL, 32'h1);
    while (!(model.wrapped[0] && model.pointer[0] >= 16)) begin
      quiet();
      bank_idle <= 8'h7f;
      step();
    end
    while (model.pointer[7] != model.pointer[0] + 1) begin
      quiet();
      bank_idle <= 8'h80;
      step();
    end
    passes_before = model.hits[K_PASS];
    while (model.hits[K_PASS] == passes_before) begin
      quiet();
      bank_idle <= 8'h81;
      step();
    end
    if (model.wrapped[0]) model.hits[K_WRAP_AT_PASS]++;
    passes_before = model.hits[K_PASS];
    while (model.hits[K_PASS] == passes_before) begin
      quiet();
      bank_idle <= 8'hfe;
      step();
    end
    read_all();
    csr(1, 1, CSR_CTL, 32'h0);
  endtask

  // ---------------------------------------------------------------- initialization
  task automatic init_run(bit cut_by_reset, bit both);
    int cut = $urandom_range(ROWS - 1, 1);
    // Scrub reads are left due when the initialization starts.
    if (both) begin
      csr(0, 1, CSR_SCRUB, 32'h0);
      csr(1, 1, CSR_CTL, 32'h1);
      idle(3);
      csr_both(CSR_CTL, 32'h8000_0000 | $urandom_range(7), 32'h8000_0001 | $urandom_range(7));
    end
    else csr($urandom_range(1), 1, CSR_CTL, 32'h8000_0000 | $urandom_range(7));
    for (int n = 0; n < ROWS + 4; n++) begin
      if (cut_by_reset && n == cut) begin
        model.hits[K_RESET_IN_INIT]++;
        do_reset();
        read_all();
        return;
      end
      // INIT written again in the last cycle of the run
      if (model.init_running && model.init_position == ROWS - 1) csr($urandom_range(1), 1, CSR_CTL, 32'h8000_0000);
      else random_cycle();
    end
  endtask

  // ================================================================ main
  initial begin
    int rounds;
    int passes_wanted;
    case_e missing;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 300;
    if (!$value$plusargs("max_print=%d", max_print)) max_print = 50;
    if (!$value$plusargs("passes=%d", passes_wanted)) passes_wanted = 2;
    quiet();
    req_valid = '0;
    model.reset();
    #1 rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;

    // reset values from both ports
    read_all();
    directed();
    do_reset();
    read_all();

    // register traffic with errors and injection
    for (int r = 0; r < rounds; r++) begin
      p_csr   = $urandom_range(60, 10);
      p_same  = $urandom_range(20);
      p_error = $urandom_range(25);
      p_ue    = $urandom_range(100);
      p_idle  = $urandom_range(100);
      p_use   = $urandom_range(50);
      repeat ($urandom_range(200, 20)) random_cycle();
      if ($urandom_range(15) == 0) do_reset($urandom_range(6, 4));
    end

    // whole scrub passes at a short interval
    p_csr      = 5;
    p_same     = 2;
    p_error    = 2;
    p_idle     = 70;
    p_scrub_on = 97;
    ivl_max    = 2;
    csr(0, 1, CSR_SCRUB, 32'h1);
    csr(1, 1, CSR_CTL, 32'h1);
    while (model.hits[K_PASS] < passes_wanted && cycle < 4_000_000) random_cycle();
    read_all();

    scrub_pass_edge();

    // PASSES near its top, set through the hierarchy because 65535 whole
    // passes take far too long to simulate
    quiet();
    @(negedge clk);
    dut.passes_q  = 16'hfffe;
    model.passes  = 16'hfffe;
    passes_wanted = model.hits[K_PASS] + 2;
    while (model.hits[K_PASS] < passes_wanted && cycle < 4_000_000) random_cycle();
    read_all();

    // initialization with traffic, INIT written again while it runs, and
    // another initialization cut by reset
    p_csr  = 20;
    p_init = 20;
    init_run(0, 1);
    p_init = 0;
    init_run(1, 0);
    init_run(0, 0);
    idle(4);

    $display("crw_ecc_tb: %0d cycles, %0d scrub reads, %0d passes, %0d injections",
             cycle, model.hits[K_SCRUB_READ], model.hits[K_PASS], model.hits[K_INJ_APPLIED]);
    $display("crw_ecc_tb: %0d several-error cycles, %0d overflows, %0d replaced, %0d CE and %0d UE saturations",
             model.hits[K_SEVERAL_ERRORS], model.hits[K_OVERFLOW], model.hits[K_REPLACE],
             model.hits[K_CE_SATURATE], model.hits[K_UE_SATURATE]);
    $display("crw_ecc_tb: %0d same-cycle writes, %0d INIT ignored, %0d two-bit injections",
             model.hits[K_SAME_WRITE], model.hits[K_INIT_IGNORED], model.hits[K_INJ_TWO_BITS]);
    for (int c = 0; c < K_NUM; c++) begin
      missing = case_e'(c);
      if (model.hits[c] == 0) fail($sformatf("case %s was never reached", missing.name()));
    end
    if (errors == 0) begin
      $display("crw_ecc_tb: PASS");
      $finish;
    end else begin
      $display("crw_ecc_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end
  end

  // cycle watchdog
  always @(posedge clk)
    if (cycle == 5_000_000) begin
      fail("watchdog: 5000000 cycles");
      $display("crw_ecc_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end

endmodule
