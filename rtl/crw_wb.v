// ============================================================================
// crw_wb.v : Response select, merge and sign extension
// ============================================================================

module crw_wb (
    wb_valid,
    wb_tag,
    wb_class,
    wb_fault,
    wb_cause,
    wb_size,
    wb_unsigned,
    wb_off,
    wb_two,
    wb_from_bank,
    wb_keep_data,
    wb_fwd_hit,
    wb_fwd_data,
    wb_sc_ok,
    ld_rdata_wb,
    st_rdata_wb,
    wb_merged,
    rsp_valid,
    rsp_tag,
    rsp_data,
    rsp_fault,
    rsp_cause
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"


  // ---------------------------------------------------------------- stage
  // verilog_format: off
  input  wire                        wb_valid;
  input  wire [CRW_TAG_W-1:0]        wb_tag;
  input  wire [CRW_CLASS_W-1:0]      wb_class;
  input  wire                        wb_fault;
  input  wire [CRW_CAUSE_W-1:0]      wb_cause;
  input  wire [CRW_ACC_SIZE_W-1:0]   wb_size;
  input  wire                        wb_unsigned;
  input  wire [CRW_BYTE_OFF_W-1:0]   wb_off;
  input  wire                        wb_two;
  input  wire [CRW_DW_WORDS-1:0]     wb_from_bank;
  input  wire [2*CRW_XLEN-1:0]       wb_keep_data;
  input  wire [2*CRW_WORD_BYTES-1:0] wb_fwd_hit;
  input  wire [2*CRW_XLEN-1:0]       wb_fwd_data;
  input  wire                        wb_sc_ok;

  // ---------------------------------------------------------------- returned data
  input  wire [2*CRW_XLEN-1:0]       ld_rdata_wb;
  input  wire [CRW_XLEN-1:0]         st_rdata_wb;
  output wire [2*CRW_XLEN-1:0]       wb_merged;

  // ---------------------------------------------------------------- response
  output wire                        rsp_valid;
  output wire [CRW_TAG_W-1:0]        rsp_tag;
  output wire [CRW_XLEN-1:0]         rsp_data;
  output wire                        rsp_fault;
  output wire [CRW_CAUSE_W-1:0]      rsp_cause;
  // verilog_format: on

  // ---------------------------------------------------------------- forwarding merge
  wire [2*CRW_XLEN-1:0] merged;

  genvar b;
  generate
    for (b = 0; b < 2 * CRW_WORD_BYTES; b = b + 1) begin : g_merge
      localparam integer WORD = b / CRW_WORD_BYTES;

      wire [7:0] bank_byte;

      assign bank_byte = wb_from_bank[WORD] ? ld_rdata_wb[b*8+:8] : wb_keep_data[b*8+:8];
      assign merged[b*8+:8] = wb_fwd_hit[b] ? wb_fwd_data[b*8+:8] : bank_byte;
    end
  endgenerate

  assign wb_merged = merged;

  // ---------------------------------------------------------------- lane select
  // The upper word takes part only for a two-word access, so a one-word load
  // never depends on data of a word it did not read.
  wire [2*CRW_XLEN-1:0] joined;
  wire [  CRW_XLEN-1:0] lanes;

  assign joined = {wb_two ? merged[2*CRW_XLEN-1:CRW_XLEN] : {CRW_XLEN{1'b0}}, merged[CRW_XLEN-1:0]};
  assign lanes = joined[{1'b0, wb_off, 3'b000}+:CRW_XLEN];

  // ---------------------------------------------------------------- extension
  reg [CRW_XLEN-1:0] load_value;

  always @(*) begin
    case (wb_size)
      CRW_SIZE_B: load_value = {{(CRW_XLEN - 8) {lanes[7] && !wb_unsigned}}, lanes[7:0]};
      CRW_SIZE_H: load_value = {{(CRW_XLEN - 16) {lanes[15] && !wb_unsigned}}, lanes[15:0]};
      default:    load_value = lanes;
    endcase
  end

  // ---------------------------------------------------------------- response
  reg [CRW_XLEN-1:0] data;

  always @(*) begin
    case (wb_class)
      CRW_CLASS_LOAD:   data = load_value;
      CRW_CLASS_ATOMIC: data = st_rdata_wb;
      CRW_CLASS_SC:     data = {{(CRW_XLEN - 1) {1'b0}}, !wb_sc_ok};
      CRW_CLASS_ACK:    data = {CRW_XLEN{1'b0}};
    endcase
  end

  assign rsp_valid = wb_valid;
  assign rsp_tag   = wb_tag;
  assign rsp_fault = wb_valid && wb_fault;
  assign rsp_cause = rsp_fault ? wb_cause : CRW_CAUSE_NONE;
  assign rsp_data  = wb_fault ? {CRW_XLEN{1'b0}} : data;

endmodule
