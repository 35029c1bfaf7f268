// ============================================================================
// crw_bank_props.sv : Proved bank copy-register properties for simulation
// ============================================================================

module crw_bank_props (
    input logic         clk,
    input logic         rst_ni,
    input logic         req,
    input logic [2:0]   op,
    input logic [1:0]   lane,
    input logic [1:0]   agent,
    input logic [11:0]  row,
    input logic [2:0]   freg,
    input logic [4:0]   wsel,
    input logic [159:0] wo_data,
    input logic [19:0]  wo_mask,
    input logic [7:0]   wo_func,
    input logic         inj,
    input logic [77:0]  inj_flip,
    input logic         hold,
    input logic [4:0]   frel,
    input logic [31:0]  rdata,
    input logic         rue,
    input logic [4:0]   fill_ue,
    input logic         scrub_req,
    input logic [11:0]  scrub_row,
    input logic         scrub_ack,
    input logic         init_valid,
    input logic [11:0]  init_row,
    input logic         err_ce,
    input logic         err_ue,
    input logic [6:0]   err_syndrome,
    input logic [11:0]  err_row,
    input logic [1:0]   err_agent,
    input logic         ram_en,
    input logic         ram_we,
    input logic [11:0]  ram_addr,
    input logic [38:0]  ram_wdata,
    input logic [38:0]  ram_rdata,
    input logic [31:0]  dec_data,
    input logic         dec_ce,
    input logic         dec_ue,
    input logic [6:0]   dec_syndrome,
    input logic [4:0]   fill_valid_q,
    input logic [4:0]   fill_ue_q,
    input logic [59:0]  fill_row_q,
    input logic [159:0] fill_data_q,
    input logic         wb_valid_q,
    input logic [11:0]  wb_row_q,
    input logic [31:0]  wb_data_q
);

  `include "crw_chk_reset.svh"

  localparam logic [2:0] OP_READ  = 3'd0;
  localparam logic [2:0] OP_FILL  = 3'd1;
  localparam logic [2:0] OP_WRITE = 3'd2;
  localparam logic [2:0] OP_MERGE = 3'd3;
  localparam logic [2:0] OP_AMO   = 3'd4;
  localparam logic [1:0] SCRUB    = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  // The synchronized reset is unknown until the clock has run, so only a
  // released reset enables the assertions.
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  wire is_read   = req && !init_valid && op == OP_READ;
  wire is_fill   = req && !init_valid && op == OP_FILL;
  wire is_write  = req && !init_valid && op == OP_WRITE;
  wire is_merge  = req && !init_valid && op == OP_MERGE;
  wire is_amo    = req && !init_valid && op == OP_AMO;
  wire ram_write = ram_en && ram_we;

  // ==========================================================================
  // Reference code
  // ==========================================================================

  `include "crw_ecc_ref.svh"

  logic [6:0]  ref_syndrome;
  logic        ref_match;
  logic [31:0] ref_data;

  always_comb begin
    ref_syndrome = crw_ecc_ref_syndrome(ram_rdata);
    ref_match    = crw_ecc_ref_ce(ram_rdata);
    ref_data     = crw_ecc_ref_data(ram_rdata);
  end

  // ==========================================================================
  // Copies of the macro words held by the registers
  // ==========================================================================

  // The simulation RAM holds every row, so each register is compared with its
  // own copy of the macro word, taken from the macro output after the read and
  // replaced by every macro write to the row. A backdoor change of a held row
  // is not seen by the copy, so tests make none while a fill is outstanding.
  logic        fill_read_q;
  logic [2:0]  fill_freg_q;
  logic [11:0] read_row_q;
  logic        any_read_q;
  logic [4:0]  copy_valid_q;
  logic [11:0] copy_row_q  [0:4];
  logic [38:0] copy_word_q [0:4];
  logic        wb_copy_valid_q;
  logic [38:0] wb_copy_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_read_q     <= 1'b0;
      any_read_q      <= 1'b0;
      copy_valid_q    <= '0;
      wb_copy_valid_q <= 1'b0;
    end else begin
      fill_read_q <= is_fill;
      any_read_q  <= is_read || is_fill || scrub_ack;
      for (int l = 0; l < 5; l++) begin
        if (frel[l] || ((is_merge || is_amo) && freg == 3'(l))) begin
          copy_valid_q[l] <= 1'b0;
        end else if (fill_read_q && fill_freg_q == 3'(l)) begin
          copy_valid_q[l] <= 1'b1;
          copy_row_q[l]   <= read_row_q;
          copy_word_q[l]  <= (ram_write && ram_addr == read_row_q) ? ram_wdata : ram_rdata;
        end else if (copy_valid_q[l] && ram_write && ram_addr == copy_row_q[l]) begin
          copy_word_q[l]  <= ram_wdata;
        end
      end
      // the write-back copy starts with the register and ends at a write
      if (!wb_valid_q) begin
        wb_copy_valid_q <= any_read_q && !(ram_write && ram_addr == read_row_q);
        wb_copy_q       <= ram_rdata;
      end else if (ram_write && ram_addr == wb_row_q) begin
        wb_copy_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (is_read || is_fill || scrub_ack) begin
      fill_freg_q <= freg;
      read_row_q  <= ram_addr;
    end
  end

  // ---------------------------------------------------------------- decoded copies
  logic [31:0] copy_data     [0:4];
  logic        copy_ce       [0:4];
  logic        copy_ue       [0:4];
  logic [31:0] wb_copy_data;
  logic        wb_copy_ce;
  logic        wb_copy_ue;
  logic [31:0] read_data;
  logic        read_ce;
  logic        read_ue;
  logic [6:0]  read_syndrome;

  for (genvar l = 0; l < 5; l++) begin : g_copy
    crw_ecc_dec u_dec (
        .codeword(copy_word_q[l]),
        .data    (copy_data[l]),
        .ce      (copy_ce[l]),
        .ue      (copy_ue[l]),
        .syndrome()
    );
  end

  crw_ecc_dec u_wb_dec (
      .codeword(wb_copy_q),
      .data    (wb_copy_data),
      .ce      (wb_copy_ce),
      .ue      (wb_copy_ue),
      .syndrome()
  );

  crw_ecc_dec u_read_dec (
      .codeword(ram_rdata),
      .data    (read_data),
      .ce      (read_ce),
      .ue      (read_ue),
      .syndrome(read_syndrome)
  );

  // ---------------------------------------------------------------- expected codewords
  logic [31:0] src_data;
  logic [3:0]  src_mask;
  logic [3:0]  src_func;
  logic [31:0] lane_data;
  logic        lane_ue;
  logic [31:0] merged;
  logic [31:0] amo_result;
  logic [31:0] byte_mask;
  logic [38:0] flip;
  logic [6:0]  merge_check;
  logic [6:0]  amo_check;
  logic [6:0]  wb_check;
  logic        written_ue;

  always_comb begin
    src_data = '0;
    src_mask = '0;
    for (int s = 0; s < 5; s++) begin
      if (wsel[s]) begin
        src_data = wo_data[s*32+:32];
        src_mask = wo_mask[s*4+:4];
      end
    end
    src_func  = wo_func[lane[0]*4+:4];
    lane_data = freg <= 3'd4 ? copy_data[freg] : 32'd0;
    lane_ue   = freg <= 3'd4 ? copy_ue[freg] : 1'b0;
    for (int b = 0; b < 4; b++) begin
      byte_mask[b*8+:8] = {8{src_mask[b]}};
    end
    merged = (src_data & byte_mask) | (lane_data & ~byte_mask);
    flip   = (inj && lane < 2'd2) ? inj_flip[lane[0]*39+:39] : 39'd0;
  end

  // Written from the instruction definitions, not from the design's ALU.
  always_comb begin
    case (src_func)
      4'd1:    amo_result = lane_data + src_data;
      4'd2:    amo_result = lane_data ^ src_data;
      4'd3:    amo_result = lane_data & src_data;
      4'd4:    amo_result = lane_data | src_data;
      4'd5:    amo_result = ($signed(lane_data) < $signed(src_data)) ? lane_data : src_data;
      4'd6:    amo_result = ($signed(lane_data) > $signed(src_data)) ? lane_data : src_data;
      4'd7:    amo_result = (lane_data < src_data) ? lane_data : src_data;
      4'd8:    amo_result = (lane_data > src_data) ? lane_data : src_data;
      default: amo_result = src_data;
    endcase
  end

  crw_ecc_enc u_merge_enc (.data(merged),       .check(merge_check));
  crw_ecc_enc u_amo_enc   (.data(amo_result),   .check(amo_check));
  crw_ecc_enc u_wb_enc    (.data(wb_copy_data), .check(wb_check));

  crw_ecc_dec u_written_dec (
      .codeword(ram_wdata),
      .data    (),
      .ce      (),
      .ue      (written_ue),
      .syndrome()
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  // ---------------------------------------------------------------- code
  // The macro output is decoded in the cycle after every read, and only
  // then. Its register powers up unknown and keeps its value through writes,
  // so a bank that has only been written (as in the DMA fill that opens the
  // AXI tests) shows no word to decode.
  p_read_known:   assert property (any_read_q |-> !$isunknown(ram_rdata));
  p_decode_synd:  assert property (any_read_q |-> dec_syndrome == ref_syndrome);
  p_decode_ce:    assert property (any_read_q |-> dec_ce == ref_match);
  p_decode_ue:    assert property (any_read_q |-> dec_ue == (ref_syndrome != 7'h00 && !ref_match));
  p_decode_data:  assert property (any_read_q |-> dec_ue || dec_data == ref_data);
  p_encode:       assert property (is_write |-> ram_wdata[38:32] ==
                                                (crw_ecc_ref_check(src_data) ^ flip[38:32]));

  // ---------------------------------------------------------------- write-back register
  p_wb_copy:      assert property (wb_valid_q |-> wb_copy_valid_q);
  p_wb_clean:     assert property (wb_valid_q |-> wb_copy_ce && !wb_copy_ue);
  p_wb_data:      assert property (wb_valid_q |-> wb_data_q == wb_copy_data);

  // ---------------------------------------------------------------- fill and write grants
  // A FILL finds its register empty with no load pending, and a MERGE or AMO
  // holds its own row in its register.
  p_fill_free:    assert property (is_fill |-> freg <= 3'd4 && !fill_valid_q[freg] &&
                                               !(fill_read_q && fill_freg_q == freg));
  p_write_filled: assert property (is_merge || is_amo
                                   |-> freg <= 3'd4 && fill_valid_q[freg] && fill_row_q[freg*12+:12] == row);

  // ---------------------------------------------------------------- one macro cycle per grant
  p_init_write:   assert property (init_valid |-> ram_write && ram_addr == init_row &&
                                                  ram_wdata == 39'd0);
  p_req_access:   assert property (req && !init_valid && !(is_amo && lane_ue)
                                   |-> ram_en && ram_addr == row &&
                                       ram_we == (is_write || is_merge || is_amo));
  p_amo_ue_quiet: assert property (is_amo && lane_ue |-> !ram_en);

  // ---------------------------------------------------------------- idle cycles
  p_wb_idle:      assert property (wb_valid_q && !req && !init_valid && !hold
                                   |-> ram_write && ram_addr == wb_row_q);
  p_scrub_due:    assert property (scrub_req && !wb_valid_q && !req && !init_valid && !hold |-> scrub_ack);
  p_hold_quiet:   assert property (hold && !req && !init_valid |-> !ram_en);

  // ---------------------------------------------------------------- scrub reads
  p_scrub_idle:   assert property (scrub_ack |-> scrub_req && !req && !init_valid && !wb_valid_q && !hold &&
                                                 ram_en && !ram_we && ram_addr == scrub_row);

  // ---------------------------------------------------------------- words written
  p_write_word:   assert property (is_write |-> ram_wdata == ({merge_check, merged} ^ flip) &&
                                                merged == src_data);
  // A merge poisons only over an uncorrectable fill and with a partial mask.
  // A mask made whole by a later store replaces the whole word.
  p_merge_word:   assert property (is_merge && !(lane_ue && src_mask != 4'hf)
                                   |-> ram_wdata == ({merge_check, merged} ^ flip));
  p_merge_poison: assert property (is_merge && lane_ue && src_mask != 4'hf
                                   |-> written_ue && ((ram_wdata[31:0] ^ src_data) & byte_mask) == 0);
  p_amo_word:     assert property (is_amo && !lane_ue
                                   |-> ram_write && ram_wdata == ({amo_check, amo_result} ^ flip));
  p_amo_no_write: assert property (is_amo && lane_ue |-> !ram_write);
  p_wb_word:      assert property (ram_write && !req && !init_valid
                                   |-> wb_valid_q && !hold && ram_addr == wb_row_q &&
                                       ram_wdata == {wb_check, wb_copy_data});

  // ---------------------------------------------------------------- results two cycles after the grant
  p_err_flags:    assert property (is_read || is_fill || scrub_ack
                                   |=> ##1 err_ce == $past(read_ce) && err_ue == $past(read_ue) &&
                                           err_syndrome == $past(read_syndrome) &&
                                           err_row == $past(read_row_q));
  p_err_agent:    assert property (is_read || is_fill
                                   |=> ##1 err_agent == $past(agent, 2));
  p_err_scrub:    assert property (scrub_ack |=> ##1 err_agent == SCRUB);
  p_read_ue:      assert property (is_read |=> ##1 rue == $past(read_ue));
  p_read_data:    assert property (is_read |=> ##1 rue || rdata == $past(read_data));
  p_amo_ue:       assert property (is_amo |=> ##1 rue == $past(lane_ue, 2));
  p_amo_data:     assert property (is_amo |=> ##1 rue || rdata == $past(lane_data, 2));

  for (genvar l = 0; l < 5; l++) begin : g_lane
    // ---------------------------------------------------------------- fill registers
    p_fill_copy: assert property (fill_valid_q[l] |-> copy_valid_q[l] &&
                                                      fill_row_q[l*12+:12] == copy_row_q[l]);
    p_fill_ue:   assert property (fill_valid_q[l] |-> fill_ue_q[l] == copy_ue[l]);
    p_fill_data: assert property (fill_valid_q[l] && !fill_ue_q[l]
                                  |-> fill_data_q[l*32+:32] == copy_data[l]);
    p_fill_out:  assert property (fill_ue[l] == (fill_valid_q[l] && fill_ue_q[l]));
  end

endmodule

bind crw_bank crw_bank_props u_bank_props (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .req         (req),
    .op          (op),
    .lane        (lane),
    .agent       (agent),
    .row         (row),
    .freg        (freg),
    .wsel        (wsel),
    .wo_data     (wo_data),
    .wo_mask     (wo_mask),
    .wo_func     (wo_func),
    .inj         (inj),
    .inj_flip    (inj_flip),
    .hold        (hold),
    .frel        (frel),
    .rdata       (rdata),
    .rue         (rue),
    .fill_ue     (fill_ue),
    .scrub_req   (scrub_req),
    .scrub_row   (scrub_row),
    .scrub_ack   (scrub_ack),
    .init_valid  (init_valid),
    .init_row    (init_row),
    .err_ce      (err_ce),
    .err_ue      (err_ue),
    .err_syndrome(err_syndrome),
    .err_row     (err_row),
    .err_agent   (err_agent),
    .ram_en      (ram_en),
    .ram_we      (ram_we),
    .ram_addr    (ram_addr),
    .ram_wdata   (ram_wdata),
    .ram_rdata   (ram_rdata),
    .dec_data    (read_data),
    .dec_ce      (read_ce),
    .dec_ue      (read_ue),
    .dec_syndrome(read_syndrome),
    .fill_valid_q(fill_valid_q),
    .fill_ue_q   (fill_ue_q),
    .fill_row_q  (fill_row_q),
    .fill_data_q (fill_data_q),
    .wb_valid_q  (wb_valid_q),
    .wb_row_q    (wb_row_q),
    .wb_data_q   (wb_data_q)
);
