// ============================================================================
// crw_bank_formal.sv : Proof harness for the bank copy registers
// ============================================================================

// ---------------------------------------------------------------- one-row RAM
// Stands in for the RAM wrapper in the proof. It keeps the codeword of one
// arbitrary row, fixed from the first cycle, and returns a free value for a
// read of any other row, so nothing is assumed of the rest of the array.
module crw_ram_4096x39 (
    input  logic        clk,
    input  logic        en,
    input  logic        we,
    input  logic [11:0] addr,
    input  logic [38:0] wdata,
    output logic [38:0] rdata
);

  // Both are left undriven on purpose: the proof flow makes an undriven wire
  // a free input in every cycle.
  logic [11:0] watch_row;
  logic [38:0] other_word;

  logic [11:0] watch_row_q;
  logic [38:0] word_q;
  logic [38:0] rdata_q;
  logic        started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    watch_row_q <= started_q ? watch_row_q : watch_row;
    if (en && we && addr == watch_row_q) begin
      word_q <= wdata;
    end
    if (en && !we) begin
      rdata_q <= addr == watch_row_q ? word_q : other_word;
    end
  end

  assign rdata = rdata_q;

endmodule

module crw_bank_formal (
    input logic        clk,
    input logic        reset_now,
    input logic        req,
    input logic [2:0]  op,
    input logic [1:0]  lane,
    input logic [1:0]  agent,
    input logic [11:0]  row,
    input logic [2:0]   freg,
    input logic [4:0]   wsel,
    input logic [159:0] wo_data,
    input logic [19:0]  wo_mask,
    input logic [14:0]  wo_freg,
    input logic [7:0]   wo_func,
    input logic [59:0]  wo_row,
    input logic [14:0]  wo_op,
    input logic [14:0]  wo_rel,
    input logic         inj,
    input logic [77:0]  inj_flip,
    input logic [1:0]   inj_double,
    input logic         hold,
    input logic [4:0]   frel,
    input logic        scrub_req,
    input logic [11:0] scrub_row,
    input logic        init_valid,
    input logic [11:0] init_row
);

  `include "crw_ecc.vh"

  // ---------------------------------------------------------------- reset
  // Reset is asserted in the first cycle and may come again at any time.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_ni = started && !reset_now;

  // ---------------------------------------------------------------- design
  logic [31:0] rdata;
  logic        rue;
  logic [4:0]  fill_ue;
  logic        scrub_ack;
  logic        err_ce;
  logic        err_ue;
  logic [6:0]  err_syndrome;
  logic [11:0] err_row;
  logic [1:0]  err_agent;

  crw_bank dut (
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
      .wo_freg     (wo_freg),
      .wo_func     (wo_func),
      .wo_row      (wo_row),
      .wo_op       (wo_op),
      .wo_rel      (wo_rel),
      .inj         (inj),
      .inj_flip    (inj_flip),
      .inj_double  (inj_double),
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
      .err_agent   (err_agent)
  );

  // ==========================================================================
  // Watched row
  // ==========================================================================

  wire [11:0] watch_row  = dut.u_ram.watch_row_q;
  wire [38:0] watch_word = dut.u_ram.word_q;
  wire        ram_en     = dut.u_ram.en;
  wire        ram_we     = dut.u_ram.we;
  wire [11:0] ram_addr   = dut.u_ram.addr;
  wire [38:0] ram_wdata  = dut.u_ram.wdata;
  wire        ram_write  = ram_en && ram_we;
  wire        watch_write = ram_write && ram_addr == watch_row;

  logic [31:0] watch_data;
  logic        watch_ce;
  logic        watch_ue;
  logic [6:0]  watch_syndrome;

  crw_ecc_dec u_watch_dec (
      .codeword(watch_word),
      .data    (watch_data),
      .ce      (watch_ce),
      .ue      (watch_ue),
      .syndrome(watch_syndrome)
  );

  // ---------------------------------------------------------------- granted source
  int          src;
  logic [31:0] src_data;
  logic [3:0]  src_mask;
  logic [2:0]  src_freg;
  logic [3:0]  src_func;

  always_comb begin
    src = 0;
    for (int s = 0; s < 5; s++) begin
      if (wsel[s]) src = s;
    end
    src_data = wo_data[src*32+:32];
    src_mask = wo_mask[src*4+:4];
    src_freg = wo_freg[src*3+:3];
    src_func = wo_func[lane[0]*4+:4];
  end

  // ---------------------------------------------------------------- expected codewords
  // The AMO result is written from the instruction definitions, so the
  // design's ALU is checked too.
  logic [31:0] merged;
  logic [31:0] amo_result;
  logic [6:0]  merge_check;
  logic [6:0]  amo_check;
  logic [6:0]  watch_check;
  logic [38:0] flip;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      merged[b*8+:8] = src_mask[b] ? src_data[b*8+:8] : watch_data[b*8+:8];
    end
    case (src_func)
      4'd1:    amo_result = watch_data + src_data;
      4'd2:    amo_result = watch_data ^ src_data;
      4'd3:    amo_result = watch_data & src_data;
      4'd4:    amo_result = watch_data | src_data;
      4'd5:    amo_result = ($signed(watch_data) < $signed(src_data)) ? watch_data : src_data;
      4'd6:    amo_result = ($signed(watch_data) < $signed(src_data)) ? src_data : watch_data;
      4'd7:    amo_result = (watch_data < src_data) ? watch_data : src_data;
      4'd8:    amo_result = (watch_data < src_data) ? src_data : watch_data;
      default: amo_result = src_data;
    endcase
    flip = (inj && lane < 2'd2) ? inj_flip[lane[0]*39+:39] : 39'd0;
  end

  crw_ecc_enc u_merge_enc (.data(merged),     .check(merge_check));
  crw_ecc_enc u_amo_enc   (.data(amo_result), .check(amo_check));
  crw_ecc_enc u_watch_enc (.data(watch_data), .check(watch_check));

  logic [31:0] written_data;
  logic        written_ce;
  logic        written_ue;
  logic [6:0]  written_syndrome;

  crw_ecc_dec u_written_dec (
      .codeword(ram_wdata),
      .data    (written_data),
      .ce      (written_ce),
      .ue      (written_ue),
      .syndrome(written_syndrome)
  );

  // ==========================================================================
  // Crossbar rules assumed
  // ==========================================================================

  localparam logic [2:0] OP_READ  = 3'd0;
  localparam logic [2:0] OP_FILL  = 3'd1;
  localparam logic [2:0] OP_WRITE = 3'd2;
  localparam logic [2:0] OP_MERGE = 3'd3;
  localparam logic [2:0] OP_AMO   = 3'd4;

  wire is_read  = req && op == OP_READ;
  wire is_fill  = req && op == OP_FILL;
  wire is_write = req && op == OP_WRITE;
  wire is_merge = req && op == OP_MERGE;
  wire is_amo   = req && op == OP_AMO;

  // ---------------------------------------------------------------- fills outstanding per register
  // A register is pending from its FILL grant up to the MERGE or AMO grant
  // that frees it or up to its release.
  logic [4:0]  pending_q;
  logic [1:0]  pending_age_q [0:4];
  logic [11:0] pending_row_q [0:4];

  always_ff @(posedge clk) begin
    for (int f = 0; f < 5; f++) begin
      if (!rst_ni) begin
        pending_q[f] <= 1'b0;
      end else if (is_fill && freg == 3'(f)) begin
        pending_q[f]     <= 1'b1;
        pending_age_q[f] <= 2'd1;
        pending_row_q[f] <= row;
      end else if (frel[f] || ((is_merge || is_amo) && freg == 3'(f))) begin
        pending_q[f] <= 1'b0;
      end else if (pending_age_q[f] != 2'd2) begin
        pending_age_q[f] <= pending_age_q[f] + 2'd1;
      end
    end
  end

  function automatic int ones(input logic [38:0] value);
    return $countones(value);
  endfunction

  wire writing = is_write || is_merge || is_amo;
  wire src_ue  = freg <= 3'd4 && fill_ue[freg];

  // the four uses of a macro cycle, in order of priority
  wire use_init  = init_valid;
  wire use_agent = req && !init_valid && !(is_amo && src_ue);
  wire use_wb    = dut.wb_valid_q && !req && !init_valid && !hold;
  wire use_scrub = scrub_ack;

  always_comb begin
    if (rst_ni) begin
      assume (!req || op <= OP_AMO);
      assume (!(init_valid && req));

      // the register of a fill or write grant belongs to its lane
      if (is_fill || is_merge || is_amo) begin
        assume (lane <= 2'd2);
        assume (lane == 2'd2 ? freg == 3'd4 : freg[2:1] == lane);
      end

      // exactly one source for a write, of the granted lane, an AMO from a head
      assume ((wsel & (wsel - 5'd1)) == 5'd0);
      assume ((wsel != 5'd0) == writing);
      if (writing) begin
        assume (lane <= 2'd2);
        assume (lane == 2'd2 ? src == 4 : (src < 4 && src / 2 == int'(lane)));
      end
      if (is_amo) begin
        assume (lane <= 2'd1 && src == 2 * int'(lane));
      end
      if (is_write) begin
        assume (src_mask == 4'hf);
      end
      if (is_amo || (is_merge && src_mask != 4'hf)) begin
        assume (src_freg == freg);
      end

      // the selected source offers the row, operation and register of the
      // grant, and the other sources offer anything
      if (writing) begin
        assume (wo_row[src*12+:12] == row);
        assume (wo_op[src*3+:3] == op);
        assume (wo_rel[src*3+:3] == freg);
      end

      // a fill goes into a register that is neither pending nor released in
      // the same cycle, and a write grant follows its own fill by two cycles
      // or more, at its row. Releases are free otherwise.
      for (int f = 0; f < 5; f++) begin
        if (is_fill && freg == 3'(f)) begin
          assume (!pending_q[f] && !frel[f]);
        end
        if ((is_merge || is_amo) && freg == 3'(f)) begin
          assume (pending_q[f] && pending_age_q[f] == 2'd2 && pending_row_q[f] == row);
        end
      end

      // injection comes with a head-source write of a hart, never with a
      // poisoned merge or an AMO over a UE fill
      assume (!inj || (writing && lane <= 2'd1 && src == 2 * int'(lane)));
      assume (!(inj && (is_amo || (is_merge && src_mask != 4'hf)) && src_ue));
    end

    // the flip of each hart has at most two bits and says when it has two
    for (int h = 0; h < 2; h++) begin
      assume (ones(inj_flip[h*39+:39]) <= 2);
      assume (inj_double[h] == (ones(inj_flip[h*39+:39]) == 2));
    end
  end

  // ==========================================================================
  // Reads of the watched row in flight
  // ==========================================================================

  logic        rd_valid_q   [1:2];
  logic        rd_result_q  [1:2];
  logic        rd_amo_q     [1:2];
  logic [31:0] rd_data_q    [1:2];
  logic        rd_ce_q      [1:2];
  logic        rd_ue_q      [1:2];
  logic [6:0]  rd_synd_q    [1:2];
  logic [1:0]  rd_agent_q   [1:2];

  wire watch_read  = (is_read || is_fill) && !init_valid && row == watch_row;
  wire watch_scrub = scrub_ack && scrub_row == watch_row;
  wire watch_amo   = is_amo && !init_valid && row == watch_row;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rd_valid_q[1] <= 1'b0;
      rd_valid_q[2] <= 1'b0;
      rd_amo_q[1]   <= 1'b0;
      rd_amo_q[2]   <= 1'b0;
    end else begin
      rd_valid_q[1] <= watch_read || watch_scrub;
      rd_amo_q[1]   <= watch_amo;
      rd_valid_q[2] <= rd_valid_q[1];
      rd_amo_q[2]   <= rd_amo_q[1];
    end
    rd_result_q[1] <= is_read;
    rd_data_q[1]   <= watch_data;
    rd_ce_q[1]     <= watch_ce;
    rd_ue_q[1]     <= watch_ue;
    rd_synd_q[1]   <= watch_syndrome;
    rd_agent_q[1]  <= watch_scrub ? CRW_ERR_SCRUB : agent;
    rd_result_q[2] <= rd_result_q[1];
    rd_data_q[2]   <= rd_data_q[1];
    rd_ce_q[2]     <= rd_ce_q[1];
    rd_ue_q[2]     <= rd_ue_q[1];
    rd_synd_q[2]   <= rd_synd_q[1];
    rd_agent_q[2]  <= rd_agent_q[1];
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // ---------------------------------------------------------------- write-back register
      if (dut.wb_valid_q && dut.wb_row_q == watch_row) begin
        a_wb_clean: assert (watch_ce && !watch_ue);
        a_wb_data:  assert (dut.wb_data_q == watch_data);
      end

      // ---------------------------------------------------------------- a fill finds its register empty with no load pending
      if (is_fill) begin
        a_fill_free: assert (!dut.fill_valid_q[freg] && !(dut.fill_q && dut.fill_freg_q == freg));
      end

      // ---------------------------------------------------------------- the register of a write grant holds its row
      if (is_merge || is_amo) begin
        a_write_filled: assert (dut.fill_valid_q[freg] && dut.fill_row_q[freg*12+:12] == row);
      end

      // ---------------------------------------------------------------- one macro access per cycle
      a_one_access: assert ($countones({use_init, use_agent, use_wb, use_scrub}) <= 1 &&
                            ram_en == (use_init || use_agent || use_wb || use_scrub));
      if (init_valid) begin
        a_init_write: assert (ram_en && ram_we && ram_addr == init_row && ram_wdata == 39'd0);
      end
      if (req && !init_valid && !(is_amo && src_ue)) begin
        a_req_access: assert (ram_en && ram_addr == row &&
                              ram_we == (is_write || is_merge || is_amo));
      end
      if (is_amo && src_ue) begin
        a_amo_ue_quiet: assert (!ram_en);
      end

      // ---------------------------------------------------------------- idle cycles
      // A pending write-back takes the first cycle without a grant, an
      // initialization or an offered second entry, and a due scrub read the
      // first one after that.
      if (dut.wb_valid_q && !req && !init_valid && !hold) begin
        a_wb_idle:    assert (ram_write && ram_addr == dut.wb_row_q);
      end
      if (scrub_req && !dut.wb_valid_q && !req && !init_valid && !hold) begin
        a_scrub_due:  assert (scrub_ack);
      end
      if (hold && !req && !init_valid) begin
        a_hold_quiet: assert (!ram_en);
      end

      // ---------------------------------------------------------------- scrub reads
      if (scrub_ack) begin
        a_scrub_idle: assert (scrub_req && !req && !init_valid && !hold && !dut.wb_valid_q &&
                              ram_en && !ram_we && ram_addr == scrub_row);
      end

      // ---------------------------------------------------------------- words written to the watched row
      if (watch_write && is_write) begin
        a_write_word: assert (ram_wdata == ({merge_check, merged} ^ flip));
      end
      if (watch_write && is_merge && !(watch_ue && src_mask != 4'hf)) begin
        a_merge_word: assert (ram_wdata == ({merge_check, merged} ^ flip));
      end
      if (watch_write && is_merge && watch_ue && src_mask != 4'hf) begin
        // the store's own bytes stay, and the word still reads as a UE
        a_merge_poison: assert (written_ue && ((ram_wdata[31:0] ^ src_data) &
                                               {{8{src_mask[3]}}, {8{src_mask[2]}},
                                                {8{src_mask[1]}}, {8{src_mask[0]}}}) == 32'd0);
      end
      if (watch_amo && !watch_ue) begin
        a_amo_word:   assert (watch_write && ram_wdata == ({amo_check, amo_result} ^ flip));
      end
      if (watch_amo && watch_ue) begin
        a_amo_no_write: assert (!watch_write);
      end
      if (watch_write && !req && !init_valid) begin
        a_wb_word:    assert (!hold && watch_ce && !watch_ue && ram_wdata == {watch_check, watch_data});
      end

      // ---------------------------------------------------------------- results two cycles after the grant
      if (rd_valid_q[2]) begin
        a_err_flags:  assert (err_ce == rd_ce_q[2] && err_ue == rd_ue_q[2]);
        a_err_fields: assert (err_syndrome == rd_synd_q[2] && err_row == watch_row &&
                              err_agent == rd_agent_q[2]);
        if (rd_result_q[2]) begin
          a_read_ue:   assert (rue == rd_ue_q[2]);
          a_read_data: assert (rd_ue_q[2] || rdata == rd_data_q[2]);
        end
      end
      if (rd_amo_q[2]) begin
        a_amo_ue:     assert (rue == rd_ue_q[2]);
        a_amo_data:   assert (rd_ue_q[2] || rdata == rd_data_q[2]);
      end
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // the macro output holds the watched word after a read of it
      if ((dut.read_q || dut.fill_q || dut.scrub_q) && dut.read_row_q == watch_row) begin
        h_read_word: assert (dut.u_ram.rdata == watch_word);
      end
      if (rd_valid_q[1]) begin
        h_read_flight: assert ((dut.read_q || dut.fill_q || dut.scrub_q) &&
                               dut.read_q == rd_result_q[1] &&
                               dut.read_row_q == watch_row && dut.read_agent_q == rd_agent_q[1]);
      end
      if (rd_amo_q[1]) begin
        h_amo_flight:  assert (dut.amo_q && dut.amo_ue_q == rd_ue_q[1] &&
                               (rd_ue_q[1] || dut.amo_old_q == rd_data_q[1]));
      end
    end
  end

  for (genvar l = 0; l < 5; l++) begin : g_freg
    always_comb begin
      if (rst_ni) begin
        // ---------------------------------------------------------------- fill registers
        if (dut.fill_valid_q[l] && dut.fill_row_q[l*12+:12] == watch_row) begin
          a_fill_ue:   assert (dut.fill_ue_q[l] == watch_ue);
          a_fill_data: assert (dut.fill_ue_q[l] || dut.fill_data_q[l*32+:32] == watch_data);
        end
        a_fill_out: assert (fill_ue[l] == (dut.fill_valid_q[l] && dut.fill_ue_q[l]));

        // ---------------------------------------------------------------- induction helpers
        if (pending_q[l] && pending_age_q[l] == 2'd1) begin
          h_fill_flight: assert (dut.fill_q && dut.fill_freg_q == 3'(l) &&
                                 dut.read_row_q == pending_row_q[l]);
        end
        if (pending_q[l] && pending_age_q[l] == 2'd2) begin
          h_fill_held:   assert (dut.fill_valid_q[l] &&
                                 dut.fill_row_q[l*12+:12] == pending_row_q[l]);
        end
        if (!pending_q[l]) begin
          h_fill_empty:  assert (!dut.fill_valid_q[l] && !(dut.fill_q && dut.fill_freg_q == 3'(l)));
        end
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // registers released while loaded, and refilled after such a release
  logic [4:0] freed_q;
  logic [4:0] refilled_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      freed_q    <= '0;
      refilled_q <= '0;
    end else begin
      freed_q <= frel & dut.fill_valid_q;
      for (int f = 0; f < 5; f++) begin
        if (is_fill && freg == 3'(f)) begin
          refilled_q[f] <= freed_q[f];
        end else if (frel[f] || ((is_merge || is_amo) && freg == 3'(f))) begin
          refilled_q[f] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_poison:      cover (watch_write && is_merge && watch_ue && src_mask != 4'hf);
      c_whole_ue:    cover (watch_write && is_merge && watch_ue && src_mask == 4'hf && inj);
      c_amo_ue:      cover (watch_amo && watch_ue);
      c_wb_write:    cover (watch_write && !req && !init_valid);
      c_fill_follow: cover (dut.fill_valid_q[0] && dut.fill_row_q[11:0] == watch_row &&
                            watch_write && is_merge && lane == 2'd2);
      c_fill_race:   cover (dut.fill_q && dut.read_row_q == watch_row && watch_write);
      c_inj_double:  cover (dut.fill_valid_q[3] && dut.fill_row_q[47:36] == watch_row &&
                            watch_write && inj && inj_double[0]);
      c_init_fill:   cover (dut.fill_valid_q[4] && dut.fill_row_q[59:48] == watch_row &&
                            init_valid && init_row == watch_row && watch_ue);
      c_second:      cover (dut.fill_valid_q[2] && dut.fill_valid_q[3] &&
                            dut.fill_row_q[35:24] == watch_row && dut.fill_row_q[47:36] == watch_row &&
                            watch_write && is_merge && wsel[3]);
      c_hold_wb:     cover (dut.wb_valid_q && dut.wb_row_q == watch_row && hold && !req && !init_valid);
      c_drop_load:   cover (dut.fill_q && dut.read_row_q == watch_row && frel[dut.fill_freg_q] &&
                            watch_write && is_write);
      c_refill:      cover (is_merge && row == watch_row && refilled_q[freg] && !watch_ue);
    end
  end

endmodule
