// ============================================================================
// crw_axi_if.sv : AXI4 slave port signal bundle
// ============================================================================

interface crw_axi_if #(
    parameter int AXI_ID_W = 4
) (
    input logic clk,
    input logic rst_ni
);

  // ---------------------------------------------------------------- write address
  logic [AXI_ID_W-1:0] s_axi_awid;
  logic [31:0]         s_axi_awaddr;
  logic [7:0]          s_axi_awlen;
  logic [2:0]          s_axi_awsize;
  logic [1:0]          s_axi_awburst;
  logic                s_axi_awlock;
  logic [3:0]          s_axi_awcache;
  logic [2:0]          s_axi_awprot;
  logic                s_axi_awvalid;
  logic                s_axi_awready;

  // ---------------------------------------------------------------- write data
  logic [63:0]         s_axi_wdata;
  logic [7:0]          s_axi_wstrb;
  logic                s_axi_wlast;
  logic                s_axi_wvalid;
  logic                s_axi_wready;

  // ---------------------------------------------------------------- write response
  logic [AXI_ID_W-1:0] s_axi_bid;
  logic [1:0]          s_axi_bresp;
  logic                s_axi_bvalid;
  logic                s_axi_bready;

  // ---------------------------------------------------------------- read address
  logic [AXI_ID_W-1:0] s_axi_arid;
  logic [31:0]         s_axi_araddr;
  logic [7:0]          s_axi_arlen;
  logic [2:0]          s_axi_arsize;
  logic [1:0]          s_axi_arburst;
  logic                s_axi_arlock;
  logic [3:0]          s_axi_arcache;
  logic [2:0]          s_axi_arprot;
  logic                s_axi_arvalid;
  logic                s_axi_arready;

  // ---------------------------------------------------------------- read data
  logic [AXI_ID_W-1:0] s_axi_rid;
  logic [63:0]         s_axi_rdata;
  logic [1:0]          s_axi_rresp;
  logic                s_axi_rlast;
  logic                s_axi_rvalid;
  logic                s_axi_rready;

  // ---------------------------------------------------------------- slave outputs at the edge
  // The master samples the slave's outputs as they were just before the edge.
  // A netlist without delays changes them in the same time step as the clock.
  clocking cb @(posedge clk);
    default input #1step;
    input s_axi_awready, s_axi_wready, s_axi_arready;
    input s_axi_bid, s_axi_bresp, s_axi_bvalid;
    input s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_rvalid;
  endclocking

endinterface
