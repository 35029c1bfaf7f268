// ============================================================================
// crw_top_chk.sv : Port handshake and reset assertions
// ============================================================================

module crw_top_chk #(
    parameter integer AXI_ID_W = 4
) (
    clk,
    rst_ni,
    rst_sync_n,
    req_valid,
    req_ready,
    req_payload,
    sq_valid,
    rsp_valid,
    csr_req_valid,
    csr_req_ready,
    csr_rsp_valid,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_aw_payload,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_w_payload,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_ar_payload,
    s_axi_rvalid,
    s_axi_bvalid
);

  // Own time unit, so that the 0.1 ns wait of the raw reset check is not
  // rounded to zero under the simulator's default precision.
  timeunit 1ns; timeprecision 1ps;

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_axi.vh"

  localparam integer REQ_W = CRW_OP_W + CRW_TAG_W + CRW_XLEN + 1 + 1 + 1 + 4 + 4;
  localparam integer AX_W  = AXI_ID_W + CRW_AXI_AW + CRW_AXI_LEN_W + 3 + 2 + 1;
  localparam integer W_W   = CRW_AXI_DW + CRW_AXI_STRB_W + 1;

  input logic                     clk;
  input logic                     rst_ni;
  input logic                     rst_sync_n;

  // ---------------------------------------------------------------- hart ports
  input logic [1:0]               req_valid;
  input logic [1:0]               req_ready;
  input logic [2*REQ_W-1:0]       req_payload;
  input logic [1:0]               sq_valid;
  input logic [1:0]               rsp_valid;
  input logic [1:0]               csr_req_valid;
  input logic [1:0]               csr_req_ready;
  input logic [1:0]               csr_rsp_valid;

  // ---------------------------------------------------------------- AXI port
  input logic                     s_axi_awvalid;
  input logic                     s_axi_awready;
  input logic [AX_W-1:0]          s_axi_aw_payload;
  input logic                     s_axi_wvalid;
  input logic                     s_axi_wready;
  input logic [W_W-1:0]           s_axi_w_payload;
  input logic                     s_axi_arvalid;
  input logic                     s_axi_arready;
  input logic [AX_W-1:0]          s_axi_ar_payload;
  input logic                     s_axi_rvalid;
  input logic                     s_axi_bvalid;

  `include "crw_chk_reset.svh"

  // The ports close with the synchronized reset alone. rst_ni falls in cycle
  // r, the ports close from r + 2 and open again in the third cycle after
  // reset, so cycles r and r + 1 work as usual.
  logic closed;

  assign closed = rst_sync_n !== 1'b1;

  // The port reset is sampled to disable the hold rules of the requesters,
  // which Verilator reports as a synchronous use of an asynchronous net.
  /* verilator lint_off SYNCASYNCNET */
  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------- hart ports
  // A request not taken stays, with its payload, until it is accepted. The
  // hart may withdraw it in a cycle in which it squashes, and a request of a
  // squash cycle may be followed by a new one.
  for (genvar h = 0; h < 2; h++) begin : g_hart
    a_req_stays: assert property (
        @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
        req_valid[h] && !req_ready[h] && !sq_valid[h]
        |=> (req_valid[h] && $stable(req_payload[h*REQ_W+:REQ_W]))
         || (sq_valid[h] && !req_valid[h]))
      else $error("hart %0d dropped or changed a request before it was taken", h);

    a_req_closed: assert property (
        @(posedge clk) disable iff (!reset_seen)
        reset_seen && closed
        |-> !(req_valid[h] && req_ready[h]) && !(csr_req_valid[h] && csr_req_ready[h]))
      else $error("hart %0d port accepted a request in reset", h);

    a_hart_quiet: assert property (
        @(posedge clk) disable iff (!reset_seen)
        reset_seen && closed
        |-> !req_ready[h] && !rsp_valid[h] && !csr_req_ready[h] && !csr_rsp_valid[h])
      else $error("hart %0d port ready or valid high in reset", h);
  end

  // ---------------------------------------------------------------- AXI port
  a_ar_stays: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(s_axi_ar_payload))
    else $error("AR dropped or changed before it was taken");

  a_aw_stays: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(s_axi_aw_payload))
    else $error("AW dropped or changed before it was taken");

  a_w_stays: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(s_axi_w_payload))
    else $error("W dropped or changed before it was taken");

  a_axi_closed: assert property (
      @(posedge clk) disable iff (!reset_seen)
      reset_seen && closed |-> !(s_axi_awvalid && s_axi_awready) && !(s_axi_wvalid && s_axi_wready)
              && !(s_axi_arvalid && s_axi_arready))
    else $error("AXI port accepted a transfer in reset");

  a_axi_quiet: assert property (
      @(posedge clk) disable iff (!reset_seen)
      reset_seen && closed |-> !s_axi_awready && !s_axi_wready && !s_axi_arready
                       && !s_axi_rvalid && !s_axi_bvalid)
    else $error("AXI ready or valid high in reset");

  // ---------------------------------------------------------------- raw reset
  // rst_ni reaches only the synchronizer, so no ready or valid output moves
  // at the instant rst_ni falls. Only the fall is checked, because the
  // testbench lets it fall a quarter nanosecond off the instants at which it
  // drives the other inputs, while the release shares an instant with them.
  logic [12:0] handshake_out;
  realtime     handshake_change = -1ns;

  assign handshake_out = {req_ready, rsp_valid, csr_req_ready, csr_rsp_valid, s_axi_awready,
                          s_axi_wready, s_axi_arready, s_axi_rvalid, s_axi_bvalid};

  always @(handshake_out) handshake_change = $realtime;

  // The stamps are compared a little later, so the order of the two events
  // inside the instant does not matter.
  always @(negedge rst_ni) begin
    realtime fall;
    fall = $realtime;
    #0.1ns;
    if (reset_seen)
      a_raw_reset_output: assert (handshake_change != fall)
      else $error("ready or valid output moved with the fall of rst_ni");
  end

endmodule

bind crw_top crw_top_chk #(.AXI_ID_W(AXI_ID_W)) u_top_chk (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .rst_sync_n      (rst_sync_n),
    .req_valid       ({h1_req_valid, h0_req_valid}),
    .req_ready       ({h1_req_ready, h0_req_ready}),
    .req_payload     ({h1_req_op, h1_req_tag, h1_req_addr, h1_req_priv, h1_req_aq, h1_req_rl,
                       h1_req_pred, h1_req_succ,
                       h0_req_op, h0_req_tag, h0_req_addr, h0_req_priv, h0_req_aq, h0_req_rl,
                       h0_req_pred, h0_req_succ}),
    .sq_valid        ({h1_sq_valid, h0_sq_valid}),
    .rsp_valid       ({h1_rsp_valid, h0_rsp_valid}),
    .csr_req_valid   ({h1_csr_req_valid, h0_csr_req_valid}),
    .csr_req_ready   ({h1_csr_req_ready, h0_csr_req_ready}),
    .csr_rsp_valid   ({h1_csr_rsp_valid, h0_csr_rsp_valid}),
    .s_axi_awvalid   (s_axi_awvalid),
    .s_axi_awready   (s_axi_awready),
    .s_axi_aw_payload({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst,
                       s_axi_awlock}),
    .s_axi_wvalid    (s_axi_wvalid),
    .s_axi_wready    (s_axi_wready),
    .s_axi_w_payload ({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
    .s_axi_arvalid   (s_axi_arvalid),
    .s_axi_arready   (s_axi_arready),
    .s_axi_ar_payload({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst,
                       s_axi_arlock}),
    .s_axi_rvalid    (s_axi_rvalid),
    .s_axi_bvalid    (s_axi_bvalid)
);
