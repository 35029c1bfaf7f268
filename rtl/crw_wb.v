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
    wb_amo,
    wb_from_bank,
    wb_keep_data,
    wb_keep_ue,
    wb_fwd_hit,
    wb_fwd_data,
    wb_sc_ok,
    ld_rdata_wb,
    ld_rue_wb,
    st_rdata_wb,
    st_rue_wb,
    wb_merged,
    wb_merged_ue,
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
  input  wire                        wb_amo;
  input  wire [CRW_DW_WORDS-1:0]     wb_from_bank;
  input  wire [2*CRW_XLEN-1:0]       wb_keep_data;
  input  wire [CRW_DW_WORDS-1:0]     wb_keep_ue;
  input  wire [2*CRW_WORD_BYTES-1:0] wb_fwd_hit;
  input  wire [2*CRW_XLEN-1:0]       wb_fwd_data;
  input  wire                        wb_sc_ok;

  // ---------------------------------------------------------------- returned data
  input  wire [2*CRW_XLEN-1:0]       ld_rdata_wb;
  input  wire [CRW_DW_WORDS-1:0]     ld_rue_wb;
  input  wire [CRW_XLEN-1:0]         st_rdata_wb;
  input  wire                        st_rue_wb;
  output wire [2*CRW_XLEN-1:0]       wb_merged;
  output wire [CRW_DW_WORDS-1:0]     wb_merged_ue;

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

  // ---------------------------------------------------------------- uncorrectable words
  // A word is poisoned when a byte the load takes from the bank lies in a word
  // read with a UE. A kept word carries the flag of its earlier pass, where
  // its forwarded bytes were already taken out.
  wire [  CRW_WORD_BYTES-1:0] size_bytes;
  wire [2*CRW_WORD_BYTES-1:0] need_bytes;
  wire [    CRW_DW_WORDS-1:0] word_ue;
  wire [    CRW_DW_WORDS-1:0] word_poison;
  wire                        load_ue;
  wire                        atom_ue;
  wire                        ue_fault;

  assign size_bytes = (wb_size == CRW_SIZE_B) ? 4'b0001 :
                      (wb_size == CRW_SIZE_H) ? 4'b0011 : 4'b1111;
  assign need_bytes = {4'b0000, size_bytes} << wb_off;

  genvar w;
  generate
    for (w = 0; w < CRW_DW_WORDS; w = w + 1) begin : g_word_ue
      wire [CRW_WORD_BYTES-1:0] bank_bytes;

      assign bank_bytes = need_bytes[w*CRW_WORD_BYTES+:CRW_WORD_BYTES]
                          & ~wb_fwd_hit[w*CRW_WORD_BYTES+:CRW_WORD_BYTES];
      assign word_ue[w] = wb_from_bank[w] ? ld_rue_wb[w] : wb_keep_ue[w];
      assign word_poison[w] = word_ue[w] & (|bank_bytes);
    end
  endgenerate

  assign wb_merged_ue = word_poison;

  // The UE terms bypass the data path and meet it only at the final zero
  // gate, so they add no level to the load data.
  assign load_ue = (wb_class == CRW_CLASS_LOAD) & (|word_poison);
  assign atom_ue = (wb_class == CRW_CLASS_ATOMIC) & st_rue_wb;
  assign ue_fault = load_ue | atom_ue;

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

  wire [CRW_CAUSE_W-1:0] ue_cause;
  wire                   any_fault;

  assign ue_cause  = (atom_ue & wb_amo) ? CRW_CAUSE_ST_ACC : CRW_CAUSE_LD_ACC;
  assign any_fault = wb_fault | ue_fault;

  assign rsp_valid = wb_valid;
  assign rsp_tag   = wb_tag;
  assign rsp_fault = wb_valid && any_fault;
  assign rsp_cause = !rsp_fault ? CRW_CAUSE_NONE : wb_fault ? wb_cause : ue_cause;
  assign rsp_data  = any_fault ? {CRW_XLEN{1'b0}} : data;

endmodule
