// ============================================================================
// crw_ram_chk.sv : SRAM input timing against the port inputs
// ============================================================================

module crw_ram_chk #(
    parameter integer AXI_ID_W = 4
) (
    clk,
    rst_ni,
    hart_in,
    axi_in,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata
);

  // Own time unit, so that instants less than a nanosecond apart are told
  // apart under the simulator's default precision.
  timeunit 1ns; timeprecision 1ps;

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_axi.vh"
  `include "crw_csr.vh"
  `include "crw_ecc.vh"

  localparam integer REQ_IN_W  = 1 + CRW_OP_W + CRW_TAG_W + CRW_XLEN + 1 + 1 + 1 + 2 * CRW_FENCE_SET_W;
  localparam integer DATA_IN_W = 1 + CRW_TAG_W + CRW_XLEN + 1 + CRW_TAG_W + 1 + CRW_TAG_W;
  localparam integer CSR_IN_W  = 1 + 1 + CRW_CSR_ADDR_W + CRW_XLEN;
  localparam integer HART_IN_W = REQ_IN_W + DATA_IN_W + CSR_IN_W;
  localparam integer AX_IN_W   = AXI_ID_W + CRW_AXI_AW + CRW_AXI_LEN_W + CRW_AXI_SIZE_W + CRW_AXI_BURST_W
                                 + 1 + CRW_AXI_CACHE_W + CRW_AXI_PROT_W + 1;
  localparam integer AXI_IN_W  = 2 * AX_IN_W + CRW_AXI_DW + CRW_AXI_STRB_W + 1 + 1 + 1 + 1;

  input logic                                clk;
  input logic                                rst_ni;

  // ---------------------------------------------------------------- port inputs other than clk and rst_ni
  input logic [2*HART_IN_W-1:0]              hart_in;
  input logic [AXI_IN_W-1:0]                 axi_in;

  // ---------------------------------------------------------------- RAM inputs of every bank
  input logic [CRW_NUM_BANKS-1:0]            ram_en;
  input logic [CRW_NUM_BANKS-1:0]            ram_we;
  input logic [CRW_NUM_BANKS*CRW_ROW_W-1:0]  ram_addr;
  input logic [CRW_NUM_BANKS*CRW_CW_W-1:0]   ram_wdata;

  `include "crw_chk_reset.svh"

  // ---------------------------------------------------------------- settling
  // Every flop of the design takes the rising edge of clk, and a path from a
  // port input to a macro is timed by the input delays of the constraints.
  // rst_ni reaches only the reset synchronizer, so an SRAM input may change
  // only in the instant of a rising clock edge or of a change of another
  // port input. A change in any other instant, such as one that follows a
  // raw rst_ni, could fall inside the setup window of the macros. The rule
  // also holds in reset. The events of an instant are gathered and judged
  // when the next instant begins, so their order inside it does not matter.
  realtime                  instant = -1.0;
  logic                     clock_rose;
  logic                     input_moved;
  logic                     reset_moved;
  logic [CRW_NUM_BANKS-1:0] banks_moved;

  function automatic void judge();
    if (reset_seen && banks_moved != '0)
      a_ram_settled: assert (clock_rose || input_moved)
      else $error("SRAM inputs of banks %b moved at %0.3f ns without a clock edge or a port input change%s",
                  banks_moved, instant, reset_moved ? ", with rst_ni" : "");
  endfunction

  function automatic void open_instant();
    if ($realtime != instant) begin
      if (instant >= 0.0) judge();
      instant     = $realtime;
      clock_rose  = 1'b0;
      input_moved = 1'b0;
      reset_moved = 1'b0;
      banks_moved = '0;
    end
  endfunction

  always @(posedge clk) begin
    open_instant();
    clock_rose = 1'b1;
  end

  always @(rst_ni) begin
    open_instant();
    reset_moved = 1'b1;
  end

  always @(hart_in or axi_in) begin
    open_instant();
    input_moved = 1'b1;
  end

  for (genvar b = 0; b < CRW_NUM_BANKS; b++) begin : g_bank
    always @(ram_en[b] or ram_we[b] or ram_addr[b*CRW_ROW_W+:CRW_ROW_W] or ram_wdata[b*CRW_CW_W+:CRW_CW_W]) begin
      open_instant();
      banks_moved[b] = 1'b1;
    end
  end

  final if (instant >= 0.0) judge();

endmodule

// Bound into the top level, which holds both the port inputs and the banks,
// so the bank unit testbench never takes it.
bind crw_top crw_ram_chk #(.AXI_ID_W(AXI_ID_W)) u_ram_chk (
    .clk      (clk),
    .rst_ni   (rst_ni),
    .hart_in  ({h1_req_valid, h1_req_op, h1_req_tag, h1_req_addr, h1_req_priv, h1_req_aq, h1_req_rl,
                h1_req_pred, h1_req_succ, h1_sd_valid, h1_sd_tag, h1_sd_data, h1_cmt_valid, h1_cmt_tag,
                h1_sq_valid, h1_sq_from, h1_csr_req_valid, h1_csr_req_write, h1_csr_req_addr,
                h1_csr_req_wdata,
                h0_req_valid, h0_req_op, h0_req_tag, h0_req_addr, h0_req_priv, h0_req_aq, h0_req_rl,
                h0_req_pred, h0_req_succ, h0_sd_valid, h0_sd_tag, h0_sd_data, h0_cmt_valid, h0_cmt_tag,
                h0_sq_valid, h0_sq_from, h0_csr_req_valid, h0_csr_req_write, h0_csr_req_addr,
                h0_csr_req_wdata}),
    .axi_in   ({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awlock,
                s_axi_awcache, s_axi_awprot, s_axi_awvalid,
                s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arlock,
                s_axi_arcache, s_axi_arprot, s_axi_arvalid,
                s_axi_wdata, s_axi_wstrb, s_axi_wlast, s_axi_wvalid, s_axi_bready, s_axi_rready}),
    .ram_en   ({g_bank[7].u_bank.u_ram.en, g_bank[6].u_bank.u_ram.en, g_bank[5].u_bank.u_ram.en,
                g_bank[4].u_bank.u_ram.en, g_bank[3].u_bank.u_ram.en, g_bank[2].u_bank.u_ram.en,
                g_bank[1].u_bank.u_ram.en, g_bank[0].u_bank.u_ram.en}),
    .ram_we   ({g_bank[7].u_bank.u_ram.we, g_bank[6].u_bank.u_ram.we, g_bank[5].u_bank.u_ram.we,
                g_bank[4].u_bank.u_ram.we, g_bank[3].u_bank.u_ram.we, g_bank[2].u_bank.u_ram.we,
                g_bank[1].u_bank.u_ram.we, g_bank[0].u_bank.u_ram.we}),
    .ram_addr ({g_bank[7].u_bank.u_ram.addr, g_bank[6].u_bank.u_ram.addr, g_bank[5].u_bank.u_ram.addr,
                g_bank[4].u_bank.u_ram.addr, g_bank[3].u_bank.u_ram.addr, g_bank[2].u_bank.u_ram.addr,
                g_bank[1].u_bank.u_ram.addr, g_bank[0].u_bank.u_ram.addr}),
    .ram_wdata({g_bank[7].u_bank.u_ram.wdata, g_bank[6].u_bank.u_ram.wdata, g_bank[5].u_bank.u_ram.wdata,
                g_bank[4].u_bank.u_ram.wdata, g_bank[3].u_bank.u_ram.wdata, g_bank[2].u_bank.u_ram.wdata,
                g_bank[1].u_bank.u_ram.wdata, g_bank[0].u_bank.u_ram.wdata})
);
