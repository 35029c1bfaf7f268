// ============================================================================
// crw_hart_if.sv : hart port and ECC interrupt signals
// ============================================================================

`timescale 1ns / 1ps

interface crw_hart_if (
    input logic clk,
    input logic rst_ni
);

  // ---------------------------------------------------------------- request
  logic        req_valid;
  logic        req_ready;
  logic [4:0]  req_op;
  logic [5:0]  req_tag;
  logic [31:0] req_addr;
  logic        req_priv;
  logic        req_aq;
  logic        req_rl;
  logic [3:0]  req_pred;
  logic [3:0]  req_succ;

  // ---------------------------------------------------------------- store data, commit, squash
  logic        sd_valid;
  logic [5:0]  sd_tag;
  logic [31:0] sd_data;
  logic        cmt_valid;
  logic [5:0]  cmt_tag;
  logic        sq_valid;
  logic [5:0]  sq_from;

  // ---------------------------------------------------------------- response
  logic        rsp_valid;
  logic [5:0]  rsp_tag;
  logic [31:0] rsp_data;
  logic        rsp_fault;
  logic [3:0]  rsp_cause;

  // ---------------------------------------------------------------- CSR
  logic        csr_req_valid;
  logic        csr_req_ready;
  logic        csr_req_write;
  logic [11:0] csr_req_addr;
  logic [31:0] csr_req_wdata;
  logic        csr_rsp_valid;
  logic [31:0] csr_rsp_rdata;
  logic        csr_rsp_error;

  // Inputs are sampled just before the edge. Outputs are driven by the agent
  // one time unit after the edge, outside the clocking block, because store
  // data for a request accepted in the same cycle needs a look at req_ready.
  clocking cb @(posedge clk);
    default input #1step;
    input rst_ni;
    input req_valid, req_ready, req_tag, req_op, req_addr;
    input sd_valid, sd_tag, cmt_valid, cmt_tag, sq_valid, sq_from;
    input rsp_valid, rsp_tag, rsp_data, rsp_fault, rsp_cause;
    input csr_req_valid, csr_req_ready, csr_req_write, csr_req_addr, csr_req_wdata;
    input csr_rsp_valid, csr_rsp_rdata, csr_rsp_error;
  endclocking

  task automatic idle();
    req_valid     = 1'b0;
    req_op        = '0;
    req_tag       = '0;
    req_addr      = '0;
    req_priv      = 1'b1;
    req_aq        = 1'b0;
    req_rl        = 1'b0;
    req_pred      = '0;
    req_succ      = '0;
    sd_valid      = 1'b0;
    sd_tag        = '0;
    sd_data       = '0;
    cmt_valid     = 1'b0;
    cmt_tag       = '0;
    sq_valid      = 1'b0;
    sq_from       = '0;
    csr_req_valid = 1'b0;
    csr_req_write = 1'b0;
    csr_req_addr  = '0;
    csr_req_wdata = '0;
  endtask

endinterface

// ---------------------------------------------------------------- ECC interrupt
interface crw_ecc_if (
    input logic clk
);

  logic ecc_irq;

  clocking cb @(posedge clk);
    default input #1step;
    input ecc_irq;
  endclocking

endinterface
