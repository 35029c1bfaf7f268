// ============================================================================
// crw_ecc_chk.sv : Bound assertions for the ECC unit
// ============================================================================

module crw_ecc_chk (
    input logic        clk,
    input logic        rst_ni,
    input logic        csr0_req_valid,
    input logic        csr0_req_write,
    input logic [11:0] csr0_req_addr,
    input logic [31:0] csr0_req_wdata,
    input logic        csr0_rsp_valid,
    input logic [31:0] csr0_rsp_rdata,
    input logic        csr0_rsp_error,
    input logic        csr1_req_valid,
    input logic        csr1_req_write,
    input logic [11:0] csr1_req_addr,
    input logic [31:0] csr1_req_wdata,
    input logic        csr1_rsp_valid,
    input logic [31:0] csr1_rsp_rdata,
    input logic        csr1_rsp_error,
    input logic [7:0]  err_ce,
    input logic [7:0]  err_ue,
    input logic [7:0]  scrub_req,
    input logic [95:0] scrub_row,
    input logic [7:0]  scrub_ack,
    input logic        init_busy,
    input logic [11:0] init_row,
    input logic [1:0]  inj_armed,
    input logic [1:0]  inj_used,
    input logic [1:0]  inj_double,
    input logic        ecc_irq,
    input logic        rec_valid_q,
    input logic        rec_ue_q,
    input logic        ceie_q,
    input logic        ueie_q,
    input logic [15:0] ce_count_q,
    input logic [15:0] ue_count_q,
    input logic [1:0]  inj_done
);

  `include "crw_chk_reset.svh"

  localparam logic [11:0] CSR_CTL = 12'h7c0;
  localparam logic [11:0] CSR_REC = 12'h7c2;
  localparam logic [11:0] CSR_CNT = 12'h7c4;
  localparam logic [11:0] CSR_INJ = 12'h7c5;
  localparam logic [11:0] CSR_TOP = 12'h7c5;
  localparam int          LAST_ROW = 4095;

  default clocking cb @(posedge clk);
  endclocking

  // The reset is sampled here only to disable the assertions.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------- CSR requests by hart
  logic [1:0]  req_valid;
  logic [1:0]  req_write;
  logic [11:0] req_addr  [0:1];
  logic [31:0] req_wdata [0:1];
  logic [1:0]  rsp_valid;
  logic [1:0]  rsp_error;
  logic [31:0] rsp_rdata [0:1];
  logic [1:0]  req_hit;
  logic [1:0]  wr_ctl_init;
  logic [1:0]  wr_rec_clear;
  logic [1:0]  wr_cnt;
  logic [1:0]  wr_inj;

  assign req_valid    = {csr1_req_valid, csr0_req_valid};
  assign req_write    = {csr1_req_write, csr0_req_write};
  assign req_addr[0]  = csr0_req_addr;
  assign req_addr[1]  = csr1_req_addr;
  assign req_wdata[0] = csr0_req_wdata;
  assign req_wdata[1] = csr1_req_wdata;
  assign rsp_valid    = {csr1_rsp_valid, csr0_rsp_valid};
  assign rsp_error    = {csr1_rsp_error, csr0_rsp_error};
  assign rsp_rdata[0] = csr0_rsp_rdata;
  assign rsp_rdata[1] = csr1_rsp_rdata;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      req_hit[h]      = req_addr[h] >= CSR_CTL && req_addr[h] <= CSR_TOP;
      wr_ctl_init[h]  = req_valid[h] && req_write[h] && req_addr[h] == CSR_CTL && req_wdata[h][31];
      wr_rec_clear[h] = req_valid[h] && req_write[h] && req_addr[h] == CSR_REC && req_wdata[h][0];
      wr_cnt[h]       = req_valid[h] && req_write[h] && req_addr[h] == CSR_CNT;
      wr_inj[h]       = req_valid[h] && req_write[h] && req_addr[h] == CSR_INJ;
    end
  end

  // ---------------------------------------------------------------- CSR handshake
  generate
    for (genvar h = 0; h < 2; h++) begin : g_csr
      a_rsp_follows_req: assert property (
          rsp_valid[h] == $past(req_valid[h]) || $past(rst_ni !== 1'b1))
        else $error("hart %0d: ECC CSR response not exactly one cycle after its request", h);

      a_rsp_idle_zero: assert property (
          !rsp_valid[h] |-> rsp_rdata[h] == 32'd0 && !rsp_error[h])
        else $error("hart %0d: ECC CSR response data or error without a response", h);

      a_rsp_error: assert property (
          req_valid[h] |=> rsp_error[h] == !$past(req_hit[h]))
        else $error("hart %0d: ECC CSR error flag does not match the number", h);

      a_error_no_data: assert property (
          rsp_valid[h] && rsp_error[h] |-> rsp_rdata[h] == 32'd0)
        else $error("hart %0d: ECC CSR error response carries data", h);

      a_ctl_reserved: assert property (
          req_valid[h] && req_addr[h] == CSR_CTL |=> rsp_rdata[h][30:3] == '0)
        else $error("hart %0d: eccctl reserved bits read as nonzero", h);

      a_inj_read_exclusive: assert property (
          req_valid[h] && req_addr[h] == CSR_INJ |=> !(rsp_rdata[h][31] && rsp_rdata[h][30]))
        else $error("hart %0d: eccinj reads DONE and ARM both set", h);
    end
  endgenerate

  // ---------------------------------------------------------------- initialization
  // Starting at row 0, one row per cycle and ending after row 4095 gives
  // exactly 4096 cycles.
  a_init_start: assert property (
      $rose(init_busy) |-> $past(|wr_ctl_init) && init_row == 12'd0)
    else $error("initialization started without a write of INIT, or not at row 0");

  a_init_steps: assert property (
      init_busy && $past(init_busy) |-> init_row == $past(init_row) + 12'd1)
    else $error("init_row did not advance by one row");

  a_init_ends: assert property (
      init_busy && init_row == 12'(LAST_ROW) |=> !init_busy)
    else $error("initialization ran past row 4095");

  a_init_full_length: assert property (
      $fell(init_busy) |-> $past(init_row) == 12'(LAST_ROW))
    else $error("initialization ended before row 4095");

  // ---------------------------------------------------------------- scrubber
  a_scrub_not_in_init: assert property (!(init_busy && |scrub_req))
    else $error("scrub_req while init_busy");

  a_scrub_ack_req: assert property ((scrub_ack & ~scrub_req) == 8'h00)
    else $error("scrub_ack without scrub_req");

  generate
    for (genvar b = 0; b < 8; b++) begin : g_bank
      a_scrub_row_steps: assert property (
          scrub_row[b*12+:12] == $past(scrub_row[b*12+:12]) + 12'($past(scrub_ack[b] && scrub_req[b])))
        else $error("bank %0d: scrub row pointer moved without an acknowledged scrub read", b);

      c_scrub_wrap: cover property (scrub_ack[b] && scrub_req[b] && scrub_row[b*12+:12] == 12'hfff);
    end
  endgenerate

  // ---------------------------------------------------------------- counters
  a_err_one_kind: assert property ((err_ce & err_ue) == 8'h00)
    else $error("a bank flags a CE and a UE in one cycle");

  a_ce_count_rises: assert property (
      !$past(|wr_cnt) |-> ce_count_q >= $past(ce_count_q))
    else $error("CE count decreased without a write");

  a_ue_count_rises: assert property (
      !$past(|wr_cnt) |-> ue_count_q >= $past(ue_count_q))
    else $error("UE count decreased without a write");

  a_ce_count_bounded: assert property (
      !$past(|wr_cnt) |-> 32'(ce_count_q) <= 32'($past(ce_count_q)) + $past($countones(err_ce)))
    else $error("CE count rose by more than the CEs found");

  a_ue_count_bounded: assert property (
      !$past(|wr_cnt) |-> 32'(ue_count_q) <= 32'($past(ue_count_q)) + $past($countones(err_ue)))
    else $error("UE count rose by more than the UEs found");

  // ---------------------------------------------------------------- record and interrupt
  a_irq_valid_record: assert property (ecc_irq |-> $past(rec_valid_q))
    else $error("ecc_irq without a valid record");

  a_irq_enabled: assert property (
      ecc_irq == $past(rec_valid_q && (rec_ue_q ? ueie_q : ceie_q)))
    else $error("ecc_irq differs from the valid record and its enable");

  a_rec_ue_kept: assert property (
      $past(rec_valid_q && rec_ue_q && !(|wr_rec_clear)) |-> rec_valid_q && rec_ue_q)
    else $error("a recorded UE was lost without a clearing write");

  // ---------------------------------------------------------------- injection
  generate
    for (genvar h = 0; h < 2; h++) begin : g_inj
      a_inj_exclusive: assert property (!(inj_done[h] && inj_armed[h]))
        else $error("hart %0d: injection DONE and ARM both set", h);

      a_inj_applied: assert property (
          inj_used[h] && inj_armed[h] && !wr_inj[h] |=> inj_done[h] && !inj_armed[h])
        else $error("hart %0d: applied injection did not set DONE and clear ARM", h);

      a_inj_used_armed: assert property (inj_used[h] |-> inj_armed[h])
        else $error("hart %0d: injection used while not armed", h);

      c_inj_applied: cover property (inj_used[h] && inj_armed[h]);
      c_inj_write_same_cycle: cover property (inj_used[h] && inj_armed[h] && wr_inj[h]);
    end
  endgenerate

  // ---------------------------------------------------------------- cover points
  c_init_done:     cover property ($fell(init_busy));
  c_both_writes:   cover property (&(req_valid & req_write) && req_addr[0] == req_addr[1]);
  c_several_err:   cover property ($countones(err_ce | err_ue) > 1);
  c_clear_and_err: cover property (|wr_rec_clear && |(err_ce | err_ue));
  c_irq:           cover property (ecc_irq);
  c_ce_saturated:  cover property (ce_count_q == 16'hffff && |err_ce);

  // ---------------------------------------------------------------- scrub passes
  // A pass is complete once every bank has read its row 4095 since the last
  // pass or since reset.
  localparam logic [11:0] CSR_SCRUB = 12'h7c1;

  logic [7:0] wrapped_q;
  logic [7:0] wrapped_now;
  logic [1:0] scrub_read_q;

  assign wrapped_now = wrapped_q | (scrub_ack & scrub_req & {
      scrub_row[7*12+:12] == 12'hfff, scrub_row[6*12+:12] == 12'hfff,
      scrub_row[5*12+:12] == 12'hfff, scrub_row[4*12+:12] == 12'hfff,
      scrub_row[3*12+:12] == 12'hfff, scrub_row[2*12+:12] == 12'hfff,
      scrub_row[1*12+:12] == 12'hfff, scrub_row[0*12+:12] == 12'hfff});

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wrapped_q    <= 8'h00;
      scrub_read_q <= 2'b00;
    end else begin
      wrapped_q    <= (&wrapped_now) ? 8'h00 : wrapped_now;
      scrub_read_q <= {req_valid[1] && req_addr[1] == CSR_SCRUB, req_valid[0] && req_addr[0] == CSR_SCRUB};
    end
  end

  c_scrub_pass:  cover property (&wrapped_now);
  c_passes_read: cover property ((scrub_read_q[0] && rsp_rdata[0][31:16] != 16'd0) ||
                                 (scrub_read_q[1] && rsp_rdata[1][31:16] != 16'd0));

  // ---------------------------------------------------------------- injection by hart
  c_inj_single_hart0: cover property (inj_used[0] && inj_armed[0] && !inj_double[0]);
  c_inj_double_hart0: cover property (inj_used[0] && inj_armed[0] && inj_double[0]);
  c_inj_single_hart1: cover property (inj_used[1] && inj_armed[1] && !inj_double[1]);
  c_inj_double_hart1: cover property (inj_used[1] && inj_armed[1] && inj_double[1]);

endmodule

bind crw_ecc crw_ecc_chk u_ecc_chk (.*);
