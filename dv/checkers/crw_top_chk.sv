// ============================================================================
// crw_top_chk.sv : Port handshake, reset and output timing assertions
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
    req_class,
    sq_valid,
    rsp_valid,
    rsp_payload,
    csr_req_valid,
    csr_req_ready,
    csr_rsp_valid,
    csr_rsp_payload,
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
    s_axi_r_payload,
    s_axi_bvalid,
    s_axi_b_payload,
    ecc_irq
);

  // Own time unit, so that instants less than a nanosecond apart are told
  // apart under the simulator's default precision.
  timeunit 1ns; timeprecision 1ps;

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_axi.vh"

  localparam integer REQ_W     = CRW_OP_W + CRW_TAG_W + CRW_XLEN + 1 + 1 + 1 + 2 * CRW_FENCE_SET_W;
  localparam integer CLASS_W   = CRW_OP_W + CRW_XLEN + 1 + 2 * CRW_FENCE_SET_W;
  localparam integer RSP_W     = CRW_TAG_W + CRW_XLEN + 1 + CRW_CAUSE_W;
  localparam integer CSR_RSP_W = CRW_XLEN + 1;
  localparam integer AX_W      = AXI_ID_W + CRW_AXI_AW + CRW_AXI_LEN_W + CRW_AXI_SIZE_W + CRW_AXI_BURST_W + 1
                               + CRW_AXI_CACHE_W + CRW_AXI_PROT_W;
  localparam integer W_W       = CRW_AXI_DW + CRW_AXI_STRB_W + 1;
  localparam integer B_W       = AXI_ID_W + CRW_AXI_RESP_W;
  localparam integer R_W       = AXI_ID_W + CRW_AXI_DW + CRW_AXI_RESP_W + 1;

  input logic                     clk;
  input logic                     rst_ni;
  input logic                     rst_sync_n;

  // ---------------------------------------------------------------- hart ports
  input logic [1:0]               req_valid;
  input logic [1:0]               req_ready;
  input logic [2*REQ_W-1:0]       req_payload;
  input logic [2*CLASS_W-1:0]     req_class;
  input logic [1:0]               sq_valid;
  input logic [1:0]               rsp_valid;
  input logic [2*RSP_W-1:0]       rsp_payload;
  input logic [1:0]               csr_req_valid;
  input logic [1:0]               csr_req_ready;
  input logic [1:0]               csr_rsp_valid;
  input logic [2*CSR_RSP_W-1:0]   csr_rsp_payload;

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
  input logic [R_W-1:0]           s_axi_r_payload;
  input logic                     s_axi_bvalid;
  input logic [B_W-1:0]           s_axi_b_payload;

  // ---------------------------------------------------------------- interrupt
  input logic                     ecc_irq;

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

  // ---------------------------------------------------------------- output timing
  // Every output is registered except X_req_ready, which may also follow the
  // class and address of the presented request (op, addr, aq, pred, succ),
  // and rst_ni reaches only the reset synchronizer. An output may therefore
  // move only in the instant of a rising clock edge or, for X_req_ready, of a
  // change of those inputs of its hart. a_raw_reset_output judges the
  // instants in which rst_ni falls or rises, a_output_registered all others.
  // The events of an instant are gathered and judged when the next instant
  // begins, so their order inside the instant does not matter.
  localparam integer OUT_N = 14;

  realtime          instant = -1.0;
  logic             clock_rose;
  logic             reset_fell;
  logic             reset_rose;
  logic [1:0]       class_moved;
  logic [OUT_N-1:0] out_moved;

  function automatic string group_name(integer group);
    case (group)
      0:       return "h0_req_ready";
      1:       return "h1_req_ready";
      2:       return "h0_rsp";
      3:       return "h1_rsp";
      4:       return "h0_csr_req_ready";
      5:       return "h1_csr_req_ready";
      6:       return "h0_csr_rsp";
      7:       return "h1_csr_rsp";
      8:       return "s_axi_awready";
      9:       return "s_axi_wready";
      10:      return "s_axi_arready";
      11:      return "s_axi_b";
      12:      return "s_axi_r";
      default: return "ecc_irq";
    endcase
  endfunction

  function automatic string group_list(logic [OUT_N-1:0] groups);
    string list = "";
    for (int g = 0; g < OUT_N; g++)
      if (groups[g]) list = {list, list == "" ? "" : ", ", group_name(g)};
    return list;
  endfunction

  function automatic void judge();
    logic [OUT_N-1:0] unexplained;
    unexplained = clock_rose ? '0 : out_moved & ~{{(OUT_N - 2) {1'b0}}, class_moved};
    if (reset_seen && (reset_fell || reset_rose)) begin
      a_raw_reset_output: assert (unexplained == '0)
      else $error("%s moved with the %s of rst_ni at %0.3f ns", group_list(unexplained),
                  reset_fell ? "fall" : "rise", instant);
    end else if (reset_seen) begin
      a_output_registered: assert (unexplained == '0)
      else $error("%s moved at %0.3f ns without a clock edge or an input that may move it",
                  group_list(unexplained), instant);
    end
  endfunction

  function automatic void open_instant();
    if ($realtime != instant) begin
      if (instant >= 0.0) judge();
      instant     = $realtime;
      clock_rose  = 1'b0;
      reset_fell  = 1'b0;
      reset_rose  = 1'b0;
      class_moved = '0;
      out_moved   = '0;
    end
  endfunction

  function automatic void note_output(integer group);
    open_instant();
    out_moved[group] = 1'b1;
  endfunction

  always @(posedge clk) begin
    open_instant();
    clock_rose = 1'b1;
  end

  always @(negedge rst_ni) begin
    open_instant();
    reset_fell = 1'b1;
  end

  always @(posedge rst_ni) begin
    open_instant();
    reset_rose = 1'b1;
  end

  for (genvar h = 0; h < 2; h++) begin : g_class
    always @(req_class[h*CLASS_W+:CLASS_W]) begin
      open_instant();
      class_moved[h] = 1'b1;
    end
  end

  always @(req_ready[0]) note_output(0);
  always @(req_ready[1]) note_output(1);
  always @(rsp_valid[0] or rsp_payload[0+:RSP_W]) note_output(2);
  always @(rsp_valid[1] or rsp_payload[RSP_W+:RSP_W]) note_output(3);
  always @(csr_req_ready[0]) note_output(4);
  always @(csr_req_ready[1]) note_output(5);
  always @(csr_rsp_valid[0] or csr_rsp_payload[0+:CSR_RSP_W]) note_output(6);
  always @(csr_rsp_valid[1] or csr_rsp_payload[CSR_RSP_W+:CSR_RSP_W]) note_output(7);
  always @(s_axi_awready) note_output(8);
  always @(s_axi_wready) note_output(9);
  always @(s_axi_arready) note_output(10);
  always @(s_axi_bvalid or s_axi_b_payload) note_output(11);
  always @(s_axi_rvalid or s_axi_r_payload) note_output(12);
  always @(ecc_irq) note_output(13);

  final if (instant >= 0.0) judge();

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
    .req_class       ({h1_req_op, h1_req_addr, h1_req_aq, h1_req_pred, h1_req_succ,
                       h0_req_op, h0_req_addr, h0_req_aq, h0_req_pred, h0_req_succ}),
    .sq_valid        ({h1_sq_valid, h0_sq_valid}),
    .rsp_valid       ({h1_rsp_valid, h0_rsp_valid}),
    .rsp_payload     ({h1_rsp_tag, h1_rsp_data, h1_rsp_fault, h1_rsp_cause,
                       h0_rsp_tag, h0_rsp_data, h0_rsp_fault, h0_rsp_cause}),
    .csr_req_valid   ({h1_csr_req_valid, h0_csr_req_valid}),
    .csr_req_ready   ({h1_csr_req_ready, h0_csr_req_ready}),
    .csr_rsp_valid   ({h1_csr_rsp_valid, h0_csr_rsp_valid}),
    .csr_rsp_payload ({h1_csr_rsp_rdata, h1_csr_rsp_error, h0_csr_rsp_rdata, h0_csr_rsp_error}),
    .s_axi_awvalid   (s_axi_awvalid),
    .s_axi_awready   (s_axi_awready),
    .s_axi_aw_payload({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst,
                       s_axi_awlock, s_axi_awcache, s_axi_awprot}),
    .s_axi_wvalid    (s_axi_wvalid),
    .s_axi_wready    (s_axi_wready),
    .s_axi_w_payload ({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
    .s_axi_arvalid   (s_axi_arvalid),
    .s_axi_arready   (s_axi_arready),
    .s_axi_ar_payload({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst,
                       s_axi_arlock, s_axi_arcache, s_axi_arprot}),
    .s_axi_rvalid    (s_axi_rvalid),
    .s_axi_r_payload ({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}),
    .s_axi_bvalid    (s_axi_bvalid),
    .s_axi_b_payload ({s_axi_bid, s_axi_bresp}),
    .ecc_irq         (ecc_irq)
);
