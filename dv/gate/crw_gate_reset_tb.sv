// ============================================================================
// crw_gate_reset_tb.sv : netlist reset check of control outputs
// ============================================================================

`timescale 1ns / 1ps

module crw_gate_reset_tb;

  localparam real PERIOD        = 15.6;
  localparam int  RESET_CYCLES  = 4;
  localparam int  CHECK_CYCLES  = 32;
  localparam real LATE_FALL     = 1.0;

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

  // ---------------------------------------------------------------- reset cycles
  // Cycle r is the first cycle at whose end rst_ni is low. The ports close
  // from r + 2 up to the end of the second cycle after reset, which ends at
  // the second rising edge after the release.
  int  low_edges  = 0;
  int  high_edges = 0;
  wire closed     = low_edges >= 2 && high_edges < 2;

  always @(posedge clk) begin
    if (rst_ni !== 1'b1) begin
      low_edges  <= low_edges + 1;
      high_edges <= 0;
    end else begin
      high_edges <= high_edges + 1;
      if (high_edges >= 2) low_edges <= 0;
    end
  end

  // ---------------------------------------------------------------- check
  // Samples fall mid-cycle, with every register started unknown. While the
  // ports are closed every control output must be low, and once they are
  // open again it must be known. The second reset falls late in a cycle, and
  // in cycles r and r + 1 the outputs must keep the values they had before
  // it, because the idle inputs leave nothing to change them.
  int          errors       = 0;
  int          closed_count = 0;
  int          open_count   = 0;
  int          held_count   = 0;
  logic [12:0] reference    = 'x;

  task automatic sample(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      if (closed) begin
        closed_count++;
        if (control !== '0) begin
          errors++;
          $display("ports closed, control outputs %b at %t", control, $time);
        end
      end else if (rst_ni === 1'b1) begin
        open_count++;
        reference = control;
        if ($isunknown(control)) begin
          errors++;
          $display("ports open, control outputs %b at %t", control, $time);
        end
      end else if (!$isunknown(reference)) begin
        held_count++;
        if (control !== reference) begin
          errors++;
          $display("cycle r + 1, control outputs %b, before reset %b at %t", control, reference,
                   $time);
        end
      end
    end
  endtask

  initial begin
    // power-up reset
    sample(RESET_CYCLES);
    rst_ni = 1'b1;
    sample(CHECK_CYCLES);

    // reset late in a cycle
    @(posedge clk);
    #(PERIOD - LATE_FALL);
    rst_ni = 1'b0;
    sample(RESET_CYCLES);
    rst_ni = 1'b1;
    sample(CHECK_CYCLES);

    if (errors == 0 && closed_count == 2 * RESET_CYCLES && held_count == 1
        && open_count == 2 * (CHECK_CYCLES - 1)) begin
      $display("crw_gate_reset_tb: PASS (%0d closed, %0d open, %0d in cycle r + 1)", closed_count,
               open_count, held_count);
    end else begin
      $error("crw_gate_reset_tb: FAIL (%0d errors; %0d closed, %0d open, %0d in cycle r + 1)", errors,
             closed_count, open_count, held_count);
    end
    $finish;
  end

endmodule
