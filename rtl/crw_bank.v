// ============================================================================
// crw_bank.v : Bank controller with byte writes and RMW
// ============================================================================

module crw_bank (
    clk,
    rst_ni,
    req,
    we,
    rmw,
    row,
    wdata,
    wmask,
    func,
    rdata,
    rmw_active,
    rmw_func,
    rmw_operand,
    ram_rdata,
    rmw_result
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_ni;

  // ---------------------------------------------------------------- request
  input  wire                      req;
  input  wire                      we;
  input  wire                      rmw;
  input  wire [CRW_ROW_W-1:0]      row;
  input  wire [CRW_XLEN-1:0]       wdata;
  input  wire [CRW_WORD_BYTES-1:0] wmask;
  input  wire [CRW_AMO_FN_W-1:0]   func;
  output wire [CRW_XLEN-1:0]       rdata;

  // ---------------------------------------------------------------- read-modify-write
  output wire                      rmw_active;
  output wire [CRW_AMO_FN_W-1:0]   rmw_func;
  output wire [CRW_XLEN-1:0]       rmw_operand;
  output wire [CRW_XLEN-1:0]       ram_rdata;
  input  wire [CRW_XLEN-1:0]       rmw_result;
  // verilog_format: on

  // ---------------------------------------------------------------- RMW state
  // The AMO read uses the macro edge at the end of t. In t+1 the crossbar
  // grants nothing here, and the ALU result is written at the end of t+1.
  reg                    rmw_active_q;
  reg [   CRW_ROW_W-1:0] rmw_row_q;
  reg [CRW_AMO_FN_W-1:0] rmw_func_q;
  reg [    CRW_XLEN-1:0] rmw_operand_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_active_q <= 1'b0;
    end else begin
      rmw_active_q <= req & rmw;
    end
  end

  always @(posedge clk) begin
    if (req & rmw) begin
      rmw_row_q     <= row;
      rmw_func_q    <= func;
      rmw_operand_q <= wdata;
    end
  end

  // ---------------------------------------------------------------- macro inputs
  wire                 ram_en;
  wire                 ram_we;
  wire [CRW_ROW_W-1:0] ram_addr;
  wire [ CRW_XLEN-1:0] ram_wdata;
  wire [ CRW_XLEN-1:0] ram_bmask;
  wire [ CRW_XLEN-1:0] byte_bmask;
  wire [ CRW_XLEN-1:0] macro_rdata;

  genvar lane;
  generate
    for (lane = 0; lane < CRW_WORD_BYTES; lane = lane + 1) begin : g_bmask
      assign byte_bmask[lane*8+:8] = {8{wmask[lane]}};
    end
  endgenerate

  assign ram_en    = req | rmw_active_q;
  assign ram_we    = (req & we) | rmw_active_q;
  assign ram_addr  = rmw_active_q ? rmw_row_q : row;
  assign ram_wdata = rmw_active_q ? rmw_result : wdata;
  assign ram_bmask = rmw_active_q ? {CRW_XLEN{1'b1}} : byte_bmask;

  crw_ram_4096x32 u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .bmask(ram_bmask),
      .rdata(macro_rdata)
  );

  // ---------------------------------------------------------------- output register
  // Loaded one cycle after every read, an RMW included, and held otherwise.
  reg                read_pending_q;
  reg [CRW_XLEN-1:0] rdata_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= req & ~we;
    end
  end

  always @(posedge clk) begin
    if (read_pending_q) begin
      rdata_q <= macro_rdata;
    end
  end

  assign rdata       = rdata_q;
  assign ram_rdata   = macro_rdata;
  assign rmw_active  = rmw_active_q;
  assign rmw_func    = rmw_func_q;
  assign rmw_operand = rmw_operand_q;

endmodule
