// ============================================================================
// crw_gate_reset_tb.sv : netlist reset check of control outputs
// ============================================================================

`timescale 1ns / 1ps

module crw_gate_reset_tb;

  localparam real PERIOD        = 15.6;
  localparam int  RESET_CYCLES  = 4;
  localparam int  CHECK_CYCLES  = 32;

  logic clk    = 1'b0;
  logic rst_ni = 1'b0;

  always #(PERIOD / 2) clk = ~clk;

  // ---------------------------------------------------------------- idle inputs
  // Every valid input is held low and every other input is left unknown.
  logic        h0_req_valid      = 1'b0;
  logic        h0_sd_valid       = 1'b0;
  logic        h0_cmt_valid      = 1'b0;
  logic        h0_sq_valid       = 1'b0;
  logic        h0_csr_req_valid  = 1'b0;
  logic        h1_req_valid      = 1'b0;
  logic        h1_sd_valid       = 1'b0;
  logic        h1_cmt_valid      = 1'b0;
  logic        h1_sq_valid       = 1'b0;
  logic        h1_csr_req_valid  = 1'b0;
  logic        s_axi_awvalid     = 1'b0;
  logic        s_axi_wvalid      = 1'b0;
  logic        s_axi_arvalid     = 1'b0;
  logic        s_axi_bready      = 1'b0;
  logic        s_axi_rready      = 1'b0;

  logic [4:0]  req_op            = 'x;
  logic [5:0]  tag               = 'x;
  logic [31:0] word              = 'x;
  logic [3:0]  nibble            = 'x;
  logic [11:0] csr_addr          = 'x;
  logic [63:0] axi_data          = 'x;
  logic [7:0]  axi_byte          = 'x;
  logic [2:0]  axi_three         = 'x;
  logic [1:0]  axi_two           = 'x;
  logic        bit_x             = 1'bx;

  // ---------------------------------------------------------------- control outputs
  wire h0_req_ready, h0_rsp_valid, h0_csr_req_ready, h0_csr_rsp_valid;
  wire h1_req_ready, h1_rsp_valid, h1_csr_req_ready, h1_csr_rsp_valid;
  wire s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid;

  wire [12:0] control = {h0_req_ready, h0_rsp_valid, h0_csr_req_ready, h0_csr_rsp_valid,
                         h1_req_ready, h1_rsp_valid, h1_csr_req_ready, h1_csr_rsp_valid,
                         s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready,
                         s_axi_rvalid};

  // ---------------------------------------------------------------- netlist
  crw_top dut (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .h0_req_valid     (h0_req_valid),
      .h0_req_ready     (h0_req_ready),
      .h0_req_op        (req_op),
      .h0_req_tag       (tag),
      .h0_req_addr      (word),
      .h0_req_priv      (bit_x),
      .h0_req_aq        (bit_x),
      .h0_req_rl        (bit_x),
      .h0_req_pred      (nibble),
      .h0_req_succ      (nibble),
      .h0_sd_valid      (h0_sd_valid),
      .h0_sd_tag        (tag),
      .h0_sd_data       (word),
      .h0_cmt_valid     (h0_cmt_valid),
      .h0_cmt_tag       (tag),
      .h0_sq_valid      (h0_sq_valid),
      .h0_sq_from       (tag),
      .h0_rsp_valid     (h0_rsp_valid),
      .h0_rsp_tag       (),
      .h0_rsp_data      (),
      .h0_rsp_fault     (),
      .h0_rsp_cause     (),
      .h0_csr_req_valid (h0_csr_req_valid),
      .h0_csr_req_ready (h0_csr_req_ready),
      .h0_csr_req_write (bit_x),
      .h0_csr_req_addr  (csr_addr),
      .h0_csr_req_wdata (word),
      .h0_csr_rsp_valid (h0_csr_rsp_valid),
      .h0_csr_rsp_rdata (),
      .h0_csr_rsp_error (),
      .h1_req_valid     (h1_req_valid),
      .h1_req_ready     (h1_req_ready),
      .h1_req_op        (req_op),
      .h1_req_tag       (tag),
      .h1_req_addr      (word),
      .h1_req_priv      (bit_x),
      .h1_req_aq        (bit_x),
      .h1_req_rl        (bit_x),
      .h1_req_pred      (nibble),
      .h1_req_succ      (nibble),
      .h1_sd_valid      (h1_sd_valid),
      .h1_sd_tag        (tag),
      .h1_sd_data       (word),
      .h1_cmt_valid     (h1_cmt_valid),
      .h1_cmt_tag       (tag),
      .h1_sq_valid      (h1_sq_valid),
      .h1_sq_from       (tag),
      .h1_rsp_valid     (h1_rsp_valid),
      .h1_rsp_tag       (),
      .h1_rsp_data      (),
      .h1_rsp_fault     (),
      .h1_rsp_cause     (),
      .h1_csr_req_valid (h1_csr_req_valid),
      .h1_csr_req_ready (h1_csr_req_ready),
      .h1_csr_req_write (bit_x),
      .h1_csr_req_addr  (csr_addr),
      .h1_csr_req_wdata (word),
      .h1_csr_rsp_valid (h1_csr_rsp_valid),
      .h1_csr_rsp_rdata (),
      .h1_csr_rsp_error (),
      .s_axi_awid       (nibble),
      .s_axi_awaddr     (word),
      .s_axi_awlen      (axi_byte),
      .s_axi_awsize     (axi_three),
      .s_axi_awburst    (axi_two),
      .s_axi_awlock     (bit_x),
      .s_axi_awcache    (nibble),
      .s_axi_awprot     (axi_three),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_wdata      (axi_data),
      .s_axi_wstrb      (axi_byte),
      .s_axi_wlast      (bit_x),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_bid        (),
      .s_axi_bresp      (),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_arid       (nibble),
      .s_axi_araddr     (word),
      .s_axi_arlen      (axi_byte),
      .s_axi_arsize     (axi_three),
      .s_axi_arburst    (axi_two),
      .s_axi_arlock     (bit_x),
      .s_axi_arcache    (nibble),
      .s_axi_arprot     (axi_three),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_rid        (),
      .s_axi_rdata      (),
      .s_axi_rresp      (),
      .s_axi_rlast      (),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready)
  );

  // ---------------------------------------------------------------- check
  // Samples fall mid-cycle. During reset every control output must be low,
  // and after release it must be known, with every register started unknown.
  int errors  = 0;
  int samples = 0;

  initial begin
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      samples++;
      if (control !== '0) begin
        errors++;
        $display("reset asserted, control outputs %b at %t", control, $time);
      end
    end

    rst_ni = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      samples++;
      if ($isunknown(control)) begin
        errors++;
        $display("reset released, control outputs %b at %t", control, $time);
      end
    end

    if (errors == 0 && samples == RESET_CYCLES + CHECK_CYCLES) begin
      $display("crw_gate_reset_tb: PASS (%0d samples)", samples);
    end else begin
      $error("crw_gate_reset_tb: FAIL (%0d of %0d samples)", errors, samples);
    end
    $finish;
  end

endmodule
