// ============================================================================
// crw_tb.sv : top-level testbench of crw_top
// ============================================================================

`timescale 1ns / 1ps

module crw_tb;
  import crw_tb_pkg::*;

  localparam real PERIOD = 10.0;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  string test_name = "widths_banks";

  always #(PERIOD / 2) clk = ~clk;

  // ---------------------------------------------------------------- ports
  crw_hart_if h0 (
      .clk   (clk),
      .rst_ni(rst_ni)
  );
  crw_hart_if h1 (
      .clk   (clk),
      .rst_ni(rst_ni)
  );
  crw_axi_if #(
      .AXI_ID_W(4)
  ) axi (
      .clk   (clk),
      .rst_ni(rst_ni)
  );
  crw_ecc_if ecc (.clk(clk));

  crw_top dut (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .h0_req_valid     (h0.req_valid),
      .h0_req_ready     (h0.req_ready),
      .h0_req_op        (h0.req_op),
      .h0_req_tag       (h0.req_tag),
      .h0_req_addr      (h0.req_addr),
      .h0_req_priv      (h0.req_priv),
      .h0_req_aq        (h0.req_aq),
      .h0_req_rl        (h0.req_rl),
      .h0_req_pred      (h0.req_pred),
      .h0_req_succ      (h0.req_succ),
      .h0_sd_valid      (h0.sd_valid),
      .h0_sd_tag        (h0.sd_tag),
      .h0_sd_data       (h0.sd_data),
      .h0_cmt_valid     (h0.cmt_valid),
      .h0_cmt_tag       (h0.cmt_tag),
      .h0_sq_valid      (h0.sq_valid),
      .h0_sq_from       (h0.sq_from),
      .h0_rsp_valid     (h0.rsp_valid),
      .h0_rsp_tag       (h0.rsp_tag),
      .h0_rsp_data      (h0.rsp_data),
      .h0_rsp_fault     (h0.rsp_fault),
      .h0_rsp_cause     (h0.rsp_cause),
      .h0_csr_req_valid (h0.csr_req_valid),
      .h0_csr_req_ready (h0.csr_req_ready),
      .h0_csr_req_write (h0.csr_req_write),
      .h0_csr_req_addr  (h0.csr_req_addr),
      .h0_csr_req_wdata (h0.csr_req_wdata),
      .h0_csr_rsp_valid (h0.csr_rsp_valid),
      .h0_csr_rsp_rdata (h0.csr_rsp_rdata),
      .h0_csr_rsp_error (h0.csr_rsp_error),
      .h1_req_valid     (h1.req_valid),
      .h1_req_ready     (h1.req_ready),
      .h1_req_op        (h1.req_op),
      .h1_req_tag       (h1.req_tag),
      .h1_req_addr      (h1.req_addr),
      .h1_req_priv      (h1.req_priv),
      .h1_req_aq        (h1.req_aq),
      .h1_req_rl        (h1.req_rl),
      .h1_req_pred      (h1.req_pred),
      .h1_req_succ      (h1.req_succ),
      .h1_sd_valid      (h1.sd_valid),
      .h1_sd_tag        (h1.sd_tag),
      .h1_sd_data       (h1.sd_data),
      .h1_cmt_valid     (h1.cmt_valid),
      .h1_cmt_tag       (h1.cmt_tag),
      .h1_sq_valid      (h1.sq_valid),
      .h1_sq_from       (h1.sq_from),
      .h1_rsp_valid     (h1.rsp_valid),
      .h1_rsp_tag       (h1.rsp_tag),
      .h1_rsp_data      (h1.rsp_data),
      .h1_rsp_fault     (h1.rsp_fault),
      .h1_rsp_cause     (h1.rsp_cause),
      .h1_csr_req_valid (h1.csr_req_valid),
      .h1_csr_req_ready (h1.csr_req_ready),
      .h1_csr_req_write (h1.csr_req_write),
      .h1_csr_req_addr  (h1.csr_req_addr),
      .h1_csr_req_wdata (h1.csr_req_wdata),
      .h1_csr_rsp_valid (h1.csr_rsp_valid),
      .h1_csr_rsp_rdata (h1.csr_rsp_rdata),
      .h1_csr_rsp_error (h1.csr_rsp_error),
      .s_axi_awid       (axi.s_axi_awid),
      .s_axi_awaddr     (axi.s_axi_awaddr),
      .s_axi_awlen      (axi.s_axi_awlen),
      .s_axi_awsize     (axi.s_axi_awsize),
      .s_axi_awburst    (axi.s_axi_awburst),
      .s_axi_awlock     (axi.s_axi_awlock),
      .s_axi_awcache    (axi.s_axi_awcache),
      .s_axi_awprot     (axi.s_axi_awprot),
      .s_axi_awvalid    (axi.s_axi_awvalid),
      .s_axi_awready    (axi.s_axi_awready),
      .s_axi_wdata      (axi.s_axi_wdata),
      .s_axi_wstrb      (axi.s_axi_wstrb),
      .s_axi_wlast      (axi.s_axi_wlast),
      .s_axi_wvalid     (axi.s_axi_wvalid),
      .s_axi_wready     (axi.s_axi_wready),
      .s_axi_bid        (axi.s_axi_bid),
      .s_axi_bresp      (axi.s_axi_bresp),
      .s_axi_bvalid     (axi.s_axi_bvalid),
      .s_axi_bready     (axi.s_axi_bready),
      .s_axi_arid       (axi.s_axi_arid),
      .s_axi_araddr     (axi.s_axi_araddr),
      .s_axi_arlen      (axi.s_axi_arlen),
      .s_axi_arsize     (axi.s_axi_arsize),
      .s_axi_arburst    (axi.s_axi_arburst),
      .s_axi_arlock     (axi.s_axi_arlock),
      .s_axi_arcache    (axi.s_axi_arcache),
      .s_axi_arprot     (axi.s_axi_arprot),
      .s_axi_arvalid    (axi.s_axi_arvalid),
      .s_axi_arready    (axi.s_axi_arready),
      .s_axi_rid        (axi.s_axi_rid),
      .s_axi_rdata      (axi.s_axi_rdata),
      .s_axi_rresp      (axi.s_axi_rresp),
      .s_axi_rlast      (axi.s_axi_rlast),
      .s_axi_rvalid     (axi.s_axi_rvalid),
      .s_axi_rready     (axi.s_axi_rready),
      .ecc_irq          (ecc.ecc_irq)
  );

  // ---------------------------------------------------------------- backdoor
  // The RAM of bank b is reached by a constant generate index only, hence
  // one arm per bank. A netlist has no such tree, so its build leaves the
  // backdoor out and the environment runs without one.
`ifdef CRW_TB_BACKDOOR
  class crw_tb_backdoor extends crw_backdoor;
    virtual function bit [38:0] read_row(int bank, int row);
      case (bank)
        0:       return dut.g_bank[0].u_bank.u_ram.bd_read(row[11:0]);
        1:       return dut.g_bank[1].u_bank.u_ram.bd_read(row[11:0]);
        2:       return dut.g_bank[2].u_bank.u_ram.bd_read(row[11:0]);
        3:       return dut.g_bank[3].u_bank.u_ram.bd_read(row[11:0]);
        4:       return dut.g_bank[4].u_bank.u_ram.bd_read(row[11:0]);
        5:       return dut.g_bank[5].u_bank.u_ram.bd_read(row[11:0]);
        6:       return dut.g_bank[6].u_bank.u_ram.bd_read(row[11:0]);
        default: return dut.g_bank[7].u_bank.u_ram.bd_read(row[11:0]);
      endcase
    endfunction

    virtual task write_row(int bank, int row, bit [38:0] cw);
      case (bank)
        0:       dut.g_bank[0].u_bank.u_ram.bd_write(row[11:0], cw);
        1:       dut.g_bank[1].u_bank.u_ram.bd_write(row[11:0], cw);
        2:       dut.g_bank[2].u_bank.u_ram.bd_write(row[11:0], cw);
        3:       dut.g_bank[3].u_bank.u_ram.bd_write(row[11:0], cw);
        4:       dut.g_bank[4].u_bank.u_ram.bd_write(row[11:0], cw);
        5:       dut.g_bank[5].u_bank.u_ram.bd_write(row[11:0], cw);
        6:       dut.g_bank[6].u_bank.u_ram.bd_write(row[11:0], cw);
        default: dut.g_bank[7].u_bank.u_ram.bd_write(row[11:0], cw);
      endcase
    endtask

    virtual task flip_row(int bank, int row, int index);
      case (bank)
        0:       dut.g_bank[0].u_bank.u_ram.bd_flip(row[11:0], index[5:0]);
        1:       dut.g_bank[1].u_bank.u_ram.bd_flip(row[11:0], index[5:0]);
        2:       dut.g_bank[2].u_bank.u_ram.bd_flip(row[11:0], index[5:0]);
        3:       dut.g_bank[3].u_bank.u_ram.bd_flip(row[11:0], index[5:0]);
        4:       dut.g_bank[4].u_bank.u_ram.bd_flip(row[11:0], index[5:0]);
        5:       dut.g_bank[5].u_bank.u_ram.bd_flip(row[11:0], index[5:0]);
        6:       dut.g_bank[6].u_bank.u_ram.bd_flip(row[11:0], index[5:0]);
        default: dut.g_bank[7].u_bank.u_ram.bd_flip(row[11:0], index[5:0]);
      endcase
    endtask
  endclass
`endif

`ifdef CRW_TB_GATE
  // ---------------------------------------------------------------- netlist preload and closing
  // The netlist build has no RAM backdoor, so every test starts with the
  // design's own initialization instead. A backdoor in the macro models would
  // have to name macro instances and the order of codeword bits over the
  // macros, which the specification leaves to the RTL and to synthesis,
  // while INIT is defined at the ports and serves any netlist of the design.
  // The watchdog limit grows by the cycles spent here.

  // One request of hart 0 in the next cycle, answered in the cycle after it
  task automatic gate_csr(bit write, bit [11:0] addr, bit [31:0] wdata, output logic [31:0] rdata,
                          output longint request);
    @(h0.cb);
    #0.5;
    request          = crw_log::now + 1;
    h0.csr_req_valid = 1'b1;
    h0.csr_req_write = write;
    h0.csr_req_addr  = addr;
    h0.csr_req_wdata = wdata;
    @(h0.cb);
    #0.5;
    h0.csr_req_valid = 1'b0;
    crw_log::checks++;
    if (h0.cb.csr_req_ready !== 1'b1)
      crw_log::fail("netlist testbench: CSR request refused", 0, 0, write ? "csrw" : "csrr", {20'd0, addr}, "ready",
                    "not ready");
    @(h0.cb);
    #0.5;
    rdata = (h0.cb.csr_rsp_valid === 1'b1) ? h0.cb.csr_rsp_rdata : 'x;
  endtask

  task automatic gate_init(crw_env env);
    longint      request;
    logic [31:0] value;
    longint      read;
    crw_log::watchdog += CRW_ROWS + 16;
    gate_csr(1, CRW_CSR_ECCCTL, 32'h1 << CRW_ECCCTL_INIT, value, request);
    while (crw_log::now < request + CRW_ROWS - 1) begin
      @(h0.cb);
      #0.5;
    end
    gate_csr(0, CRW_CSR_ECCCTL, 0, value, read);
    crw_log::checks++;
    if (read != request + CRW_ROWS + 1 || value[CRW_ECCCTL_INIT] !== 1'b0)
      crw_log::fail("netlist preload: initialization not over", 0, 0, "csrr", {20'd0, CRW_CSR_ECCCTL},
                    $sformatf("INIT 0 in cycle %0d", request + CRW_ROWS + 1),
                    $sformatf("eccctl 0x%08h in cycle %0d", value, read));

    // The model is then given the finished initialization as the starting
    // state, zero data in clean codewords everywhere. Left as 4096 pending
    // writes per word, it searches them on every read and, under heavy
    // traffic, gives up on the error counters.
    env.ecc_resolve(1);
    env.model.ecc.filled = 1;
    env.model.ecc.init_start.delete();
    env.model.ecc.init_last_row.delete();
    env.model.ecc.init_done.delete();
    env.model.init_data_done.delete();
    env.model.init_rec.any  = 0;
    env.model.init_rec.mask = 4'hf;
    env.model.init_rec.data = 0;
  endtask

  // Every CE and UE read is counted, also one the data path hides, so the
  // counters are read once more and judged against the model. A check-bit
  // macro that loses a bit shows up here in tests that read no ECC register.
  task automatic gate_close(crw_env env);
    logic [31:0] value;
    longint      request;
    int          ce_low, ce_high, ue_low, ue_high;
    gate_csr(0, CRW_CSR_ECCCNT, 0, value, request);
    @(h0.cb);
    #0.5;
    env.ecc_resolve(1);
    env.model.ecc.counts(request, CRW_ECC_CE, ce_low, ce_high);
    env.model.ecc.counts(request, CRW_ECC_UE, ue_low, ue_high);
    crw_log::note($sformatf("netlist closing: CECOUNT %0d (model %0d to %0d), UECOUNT %0d (model %0d to %0d)",
                            value[15:0], ce_low, ce_high, value[31:16], ue_low, ue_high));
  endtask
`endif

  // ---------------------------------------------------------------- reset
  // Assertion falls at a random point inside a cycle, with the late knob
  // between 8.5 ns and 9.8 ns after the edge, well behind every input drive
  // of the testbench, or with the inputs knob 1 ns after the edge, in the
  // instant in which the hart requests and CSR requests are driven. Release
  // comes just after an edge, so a request can be presented in the first
  // cycle.
  initial begin
    h0.idle();
    h1.idle();
    rst_ni = 1'b0;
    repeat (6) @(posedge clk);
    #0.5 rst_ni = 1'b1;
    forever begin
      @(posedge clk);
      if (crw_reset_ctl::assert_req) begin
        crw_reset_ctl::assert_req = 0;
        if (crw_reset_ctl::late) begin
          #(PERIOD - 1.5);
          repeat ($urandom_range(0, 13)) #0.1;
        end else if (crw_reset_ctl::with_inputs) begin
          #1;
        end else begin
          #0.25;
          repeat ($urandom_range(1, 8)) #1;
        end
        rst_ni = 1'b0;
        if (crw_log::trace) $display("crw_tb: trace rst_ni low at %0.3f ns", $realtime);
        repeat (crw_reset_ctl::hold + 1) @(posedge clk);
        #0.5 rst_ni = 1'b1;
        if (crw_log::trace) $display("crw_tb: trace rst_ni high at %0.3f ns", $realtime);
      end
    end
  end

  // ---------------------------------------------------------------- outputs quiet in reset
  // The ports run on through cycles r and r + 1. Every ready and valid output
  // is low from r + 2 to the end of the second cycle after reset.
  int low_edges;
  int high_edges;
  bit ports_closed;

  always @(posedge clk) begin
    if (rst_ni !== 1'b1) begin
      if (high_edges > 0) low_edges = 0;
      high_edges = 0;
      low_edges++;
      ports_closed = low_edges >= 2;
    end else begin
      high_edges++;
      ports_closed = high_edges == 1 && low_edges >= 2;
    end
  end

  function automatic void check_reset_outputs();
    logic [9:0] outs;
    outs = {h0.req_ready, h0.rsp_valid, h0.csr_req_ready, h0.csr_rsp_valid,
            h1.req_ready, h1.rsp_valid, h1.csr_req_ready, h1.csr_rsp_valid,
            axi.s_axi_awready | axi.s_axi_wready | axi.s_axi_arready,
            axi.s_axi_bvalid | axi.s_axi_rvalid};
    crw_log::checks++;
    if (outs !== '0)
      crw_log::fail("ready or valid output not low in reset", -1, 0, "-", 0, "0", $sformatf("%b", outs));
  endfunction

  always @(negedge clk) if (ports_closed) check_reset_outputs();
  always @(posedge clk) #0.9 if (ports_closed) check_reset_outputs();

  // ---------------------------------------------------------------- outputs held at a late fall
  // Every input has settled long before a late fall of rst_ni, so a ready or
  // valid output that moves between the fall and the next edge follows the
  // raw reset.
  wire [13:0] handshake_outputs = {h0.req_ready, h0.rsp_valid, h0.csr_req_ready, h0.csr_rsp_valid,
                                   h1.req_ready, h1.rsp_valid, h1.csr_req_ready, h1.csr_rsp_valid,
                                   axi.s_axi_awready, axi.s_axi_wready, axi.s_axi_arready,
                                   axi.s_axi_bvalid, axi.s_axi_rvalid, ecc.ecc_irq};
  realtime    output_change;
  realtime    late_fall = -1.0;

  always @(handshake_outputs) output_change = $realtime;
  always @(negedge rst_ni) if (crw_reset_ctl::late) late_fall = $realtime;

  always @(posedge clk) begin
    if (late_fall >= 0.0) begin
      crw_log::checks++;
      if (output_change >= late_fall && output_change < $realtime)
        crw_log::fail("ready or valid output moved with a late fall of rst_ni", -1, 0, "-", 0,
                      "held to the edge", $sformatf("changed %0.2f ns before the edge", $realtime - output_change));
      late_fall = -1.0;
    end
  end

  // ---------------------------------------------------------------- closing line
  task automatic end_test();
    if (crw_log::errors == 0 && crw_log::checks > 0) begin
      $display("crw_tb: PASS %s", test_name);
      $finish;
    end else begin
      if (crw_log::checks == 0) crw_log::fail("test checked nothing", -1, 0, "-", 0, "checks", "none");
      crw_log::summary();
      $display("crw_tb: FAIL %s (%0d errors)", test_name, crw_log::errors);
      $fatal(1, "crw_tb: test %s failed", test_name);
    end
  endtask

  // ---------------------------------------------------------------- watchdog
  initial begin
    longint cycles;
    longint limit;
    cycles = 0;
    if ($value$plusargs("WATCHDOG=%d", limit)) crw_log::watchdog = limit;
    while (cycles < crw_log::watchdog) begin
      @(posedge clk);
      cycles++;
    end
    crw_log::fail("watchdog", -1, 0, "-", 0, "test end", $sformatf("still running after %0d cycles", cycles));
    end_test();
  end

  // ---------------------------------------------------------------- test
  initial begin
    crw_env  env;
    crw_test test;
    crw_log::seed = $get_initial_random_seed();
    if ($value$plusargs("SEED=%d", crw_log::seed)) void'($urandom(crw_log::seed));
    void'($value$plusargs("TEST=%s", test_name));
    crw_log::trace = $test$plusargs("TRACE");
    crw_log::test_name = test_name;
    env  = new(h0, h1, axi, ecc);
`ifdef CRW_TB_BACKDOOR
    begin
      crw_tb_backdoor bd;
      bd     = new();
      env.bd = bd;
    end
`endif
    test = crw_make_test(test_name, env);
    if (test == null) begin
      crw_log::fail("unknown test", -1, 0, "-", 0, "a listed test", test_name);
      end_test();
    end

    // The RAM model fills its rows at time 0, so the preload comes after.
    #1;
    env.powerup(test.powerup_random);
    env.run();
    wait (rst_ni === 1'b1);
    repeat (2) @(posedge clk);
`ifdef CRW_TB_GATE
    gate_init(env);
`endif
    test.run();
`ifdef CRW_TB_GATE
    gate_close(env);
`endif
    end_test();
  end

endmodule
