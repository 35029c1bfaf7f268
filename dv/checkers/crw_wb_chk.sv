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

  // ---------------------------------------------------------------- corrected words
  // The words read for this hart are classed at their grant from the
  // simulation model of the RAM, and the class is delayed to the response.
  localparam logic [6:0][31:0] CHECK_MASK = {
      32'hFFFC_0000, 32'hF803_FE00, 32'h8783_81F8, 32'h4460_71C7,
      32'h225A_4D36, 32'h1135_2AAD, 32'h088C_965B};

  function automatic logic [38:0] stored_at(input logic [2:0] bank, input logic [11:0] row);
    case (bank)
      3'd0:    return crw_top.g_bank[0].u_bank.u_ram.mem_q[row];
      3'd1:    return crw_top.g_bank[1].u_bank.u_ram.mem_q[row];
      3'd2:    return crw_top.g_bank[2].u_bank.u_ram.mem_q[row];
      3'd3:    return crw_top.g_bank[3].u_bank.u_ram.mem_q[row];
      3'd4:    return crw_top.g_bank[4].u_bank.u_ram.mem_q[row];
      3'd5:    return crw_top.g_bank[5].u_bank.u_ram.mem_q[row];
      3'd6:    return crw_top.g_bank[6].u_bank.u_ram.mem_q[row];
      default: return crw_top.g_bank[7].u_bank.u_ram.mem_q[row];
    endcase
  endfunction

  function automatic logic is_ce(input logic [38:0] cw);
    logic [6:0] s;
    for (int j = 0; j < 7; j++) s[j] = ^(cw[31:0] & CHECK_MASK[j]) ^ cw[32+j];
    return $countones(s) == 1 || ($countones(s) == 3 && !(s inside {7'h07, 7'h38, 7'h49}));
  endfunction

  wire [1:0]  ld_gnt_is    = crw_hart.ld_gnt_is;
  wire [29:0] ld_waddr_is  = crw_hart.ld_waddr_is;
  wire [1:0]  st_gnt_is    = crw_hart.st_gnt_is;
  wire [1:0]  st_kind_is   = crw_hart.st_kind_is;
  wire [13:0] st_dwaddr_is = crw_hart.st_dwaddr_is;

  logic [1:0] ld_ce_q [1:2];
  logic       lr_ce_q [1:2];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_ce_q[1] <= 2'b00;
      ld_ce_q[2] <= 2'b00;
      lr_ce_q[1] <= 1'b0;
      lr_ce_q[2] <= 1'b0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        ld_ce_q[1][w] <= ld_gnt_is[w] && is_ce(stored_at(ld_waddr_is[w*15+:3], ld_waddr_is[w*15+3+:12]));
      end
      lr_ce_q[1] <= st_gnt_is != 2'b00 && st_kind_is == CRW_KIND_LR
                    && is_ce(stored_at({st_dwaddr_is[1:0], st_gnt_is[1]}, st_dwaddr_is[13:2]));
      ld_ce_q[2] <= ld_ce_q[1];
      lr_ce_q[2] <= lr_ce_q[1];
    end
  end

  logic [7:0] ce_byte;

  always_comb begin
    for (int b = 0; b < 8; b++) ce_byte[b] = need[b] && !wb_fwd_hit[b] && wb_from_bank[b/4] && ld_ce_q[2][b/4];
  end

  wire load_ok  = wb_valid && !wb_fault && wb_class == CLASS_LOAD;
  wire fwd_part = (need & wb_fwd_hit) != '0 && (need & ~wb_fwd_hit) != '0;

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

  c_load_ce: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      load_ok && !load_ue && !wb_two && (need & wb_fwd_hit) == '0 && ce_byte != '0);

  c_misaligned_ce: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      load_ok && !load_ue && wb_two && ce_byte != '0);

  c_misaligned_ue: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      load_ok && wb_two && load_ue);

  c_fwd_load_ce: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      load_ok && !load_ue && fwd_part && ce_byte != '0);

  c_fwd_load_ue: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      load_ok && fwd_part && load_ue);

  c_lr_ce: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      wb_valid && !wb_fault && wb_class == CLASS_ATOMIC && !wb_amo && lr_ce_q[2]);

endmodule

// crw_wb has no clock, so the checker takes the clock of the enclosing hart.
bind crw_wb crw_wb_chk u_wb_chk (
    .clk   (crw_hart.clk),
    .rst_ni(crw_hart.rst_ni),
    .*
);
