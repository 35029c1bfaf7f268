// ============================================================================
// crw_wb_chk.sv : Writeback response assertions
// ============================================================================

module crw_wb_chk (
    input logic        clk,
    input logic        rst_ni,
    input logic        wb_valid,
    input logic [5:0]  wb_tag,
    input logic [1:0]  wb_class,
    input logic        wb_fault,
    input logic [3:0]  wb_cause,
    input logic [1:0]  wb_size,
    input logic        wb_unsigned,
    input logic [1:0]  wb_off,
    input logic        wb_two,
    input logic        wb_amo,
    input logic [1:0]  wb_from_bank,
    input logic [63:0] wb_keep_data,
    input logic [1:0]  wb_keep_ue,
    input logic [7:0]  wb_fwd_hit,
    input logic [63:0] wb_fwd_data,
    input logic        wb_sc_ok,
    input logic [63:0] ld_rdata_wb,
    input logic [1:0]  ld_rue_wb,
    input logic [31:0] st_rdata_wb,
    input logic        st_rue_wb,
    input logic [63:0] wb_merged,
    input logic [1:0]  wb_merged_ue,
    input logic        rsp_valid,
    input logic [5:0]  rsp_tag,
    input logic [31:0] rsp_data,
    input logic        rsp_fault,
    input logic [3:0]  rsp_cause
);

  `include "crw_chk_reset.svh"

  `include "crw_ops.vh"

  localparam logic [1:0] CLASS_LOAD   = 2'd0;
  localparam logic [1:0] CLASS_ACK    = 2'd1;
  localparam logic [1:0] CLASS_ATOMIC = 2'd2;
  localparam logic [1:0] CLASS_SC     = 2'd3;

  // ---------------------------------------------------------------- uncorrectable bytes
  // Bytes the load reads, and those among them taken from a bank word read
  // with a UE: from this pass, or from the pass that kept the word.
  logic [7:0] need;
  logic [7:0] ue_byte;

  always_comb begin
    need = '0;
    for (int k = 0; k < (1 << wb_size); k++) need[int'(wb_off) + k] = 1'b1;
    for (int b = 0; b < 8; b++)
      ue_byte[b] = need[b] && !wb_fwd_hit[b]
                   && (wb_from_bank[b/4] ? ld_rue_wb[b/4] : wb_keep_ue[b/4]);
  end

  wire load_ue = wb_class == CLASS_LOAD && ue_byte != '0;
  wire atom_ue = wb_class == CLASS_ATOMIC && st_rue_wb;

  // ---------------------------------------------------------------- pass-through
  a_valid: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      rsp_valid == wb_valid)
    else $error("rsp_valid differs from wb_valid");

  a_tag: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid |-> rsp_tag == wb_tag)
    else $error("response tag differs from the WB tag");

  // ---------------------------------------------------------------- faults
  a_fault: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && wb_fault |-> rsp_fault && rsp_cause == wb_cause && rsp_data == '0)
    else $error("fault response with data or a wrong cause");

  a_no_fault: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && !load_ue && !atom_ue |-> !rsp_fault)
    else $error("fault flag without a fault");

  a_load_ue: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && load_ue
      |-> rsp_fault && rsp_cause == CRW_CAUSE_LD_ACC && rsp_data == '0)
    else $error("load byte from an uncorrectable word answered without an access fault");

  a_lr_ue: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && atom_ue && !wb_amo
      |-> rsp_fault && rsp_cause == CRW_CAUSE_LD_ACC && rsp_data == '0)
    else $error("LR of an uncorrectable word answered without a load access fault");

  a_amo_ue: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && atom_ue && wb_amo
      |-> rsp_fault && rsp_cause == CRW_CAUSE_ST_ACC && rsp_data == '0)
    else $error("AMO over an uncorrectable word answered without a store access fault");

  a_keep_ue: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_from_bank != 2'b00 && !$isunknown(ld_rue_wb & wb_from_bank)
      |-> wb_merged_ue == {|ue_byte[7:4], |ue_byte[3:0]})
    else $error("UE flag of a kept word differs from the bytes read");

  // ---------------------------------------------------------------- classes
  a_ack_zero: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && wb_class == CLASS_ACK |-> rsp_data == '0)
    else $error("acknowledge carries data");

  a_sc_result: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && wb_class == CLASS_SC |-> rsp_data == {31'd0, !wb_sc_ok})
    else $error("SC result is not 0 on success and 1 on failure");

  a_atomic_data: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && !atom_ue && wb_class == CLASS_ATOMIC |-> rsp_data == st_rdata_wb)
    else $error("atomic response is not the store-lane read data");

  // ---------------------------------------------------------------- extension
  a_byte_extend: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && wb_class == CLASS_LOAD && wb_size == CRW_SIZE_B
      |-> rsp_data[31:8] == (wb_unsigned ? 24'd0 : {24{rsp_data[7]}}))
    else $error("byte load badly extended");

  a_half_extend: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && wb_class == CLASS_LOAD && wb_size == CRW_SIZE_H
      |-> rsp_data[31:16] == (wb_unsigned ? 16'd0 : {16{rsp_data[15]}}))
    else $error("halfword load badly extended");

  // ---------------------------------------------------------------- merge
  for (genvar b = 0; b < 8; b++) begin : g_merge
    a_merge_byte: assert property (
        @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
        wb_merged[b*8+:8] === (wb_fwd_hit[b] ? wb_fwd_data[b*8+:8]
            : wb_from_bank[b/4] ? ld_rdata_wb[b*8+:8] : wb_keep_data[b*8+:8]))
      else $error("merged byte %0d from the wrong source", b);
  end

  // ---------------------------------------------------------------- cover points
  c_two_word_load: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && wb_class == CLASS_LOAD && wb_two);

  c_split_sources: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && wb_class == CLASS_LOAD && wb_two && wb_from_bank == 2'b10 && wb_fwd_hit != '0);

  c_load_ue: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && load_ue);

  c_kept_ue: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && wb_class == CLASS_LOAD && wb_from_bank != 2'b11 && wb_two
      && (wb_keep_ue & ~wb_from_bank) != '0);

  c_ue_forwarded: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && wb_class == CLASS_LOAD && (ld_rue_wb & wb_from_bank) != '0 && !load_ue);

  c_amo_ue: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && atom_ue && wb_amo);

endmodule

// crw_wb has no clock, so the checker takes the clock of the enclosing hart.
bind crw_wb crw_wb_chk u_wb_chk (
    .clk   (crw_hart.clk),
    .rst_ni(crw_hart.rst_ni),
    .*
);
