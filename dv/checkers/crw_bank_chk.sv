// ============================================================================
// crw_bank_chk.sv : Bound assertions for the bank controller
// ============================================================================

module crw_bank_chk (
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
    input logic [31:0]  rdata,
    input logic         rue,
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
    input logic [4:0]   fill_valid,
    input logic [4:0]   fill_ue,
    input logic [59:0]  fill_row,
    input logic [159:0] fill_data,
    input logic         wb_valid,
    input logic [11:0]  wb_row,
    input logic [31:0]  wb_data,
    input logic         ram_en,
    input logic         ram_we,
    input logic [11:0]  ram_addr,
    input logic [38:0]  ram_wdata,
    input logic [38:0]  ram_rdata
);

  `include "crw_chk_reset.svh"

  localparam logic [2:0] OP_READ  = 3'd0;
  localparam logic [2:0] OP_FILL  = 3'd1;
  localparam logic [2:0] OP_WRITE = 3'd2;
  localparam logic [2:0] OP_MERGE = 3'd3;
  localparam logic [2:0] OP_AMO   = 3'd4;
  localparam logic [1:0] SCRUBBER = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  // The reset is sampled here only to disable the assertions.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------- reference code
  // The check matrix is built here from its definition: the 32 weight-3
  // columns in increasing order without 0x07, 0x38 and 0x49 for the data
  // bits, then the unit columns of the check bits.
  logic [6:0] column[0:38];

  initial begin
    int n;
    n = 0;
    for (int v = 1; v < 128; v++) begin
      if ($countones(v) == 3 && v != 'h07 && v != 'h38 && v != 'h49) begin
        column[n] = 7'(v);
        n++;
      end
    end
    for (int j = 0; j < 7; j++) column[32+j] = 7'(1 << j);
  end

  function automatic logic [6:0] syndrome_of(input logic [38:0] cw);
    syndrome_of = '0;
    for (int i = 0; i < 39; i++) if (cw[i]) syndrome_of ^= column[i];
  endfunction

  function automatic logic [6:0] check_of(input logic [31:0] data);
    check_of = syndrome_of({7'd0, data});
  endfunction

  // Returns {ue, ce, syndrome, corrected data}.
  function automatic logic [40:0] decode(input logic [38:0] cw);
    logic [6:0]  s;
    logic        hit;
    logic [31:0] data;
    s    = syndrome_of(cw);
    hit  = 1'b0;
    data = cw[31:0];
    for (int i = 0; i < 39; i++) begin
      if (s != 0 && column[i] == s) begin
        hit = 1'b1;
        if (i < 32) data[i] = ~data[i];
      end
    end
    decode = {s != 0 && !hit, hit, s, data};
  endfunction

  // ---------------------------------------------------------------- reference ALU
  function automatic logic [31:0] alu_ref(input logic [3:0] fn, input logic [31:0] old,
                                          input logic [31:0] opd);
    case (fn)
      4'd1:    return old + opd;
      4'd2:    return old ^ opd;
      4'd3:    return old & opd;
      4'd4:    return old | opd;
      4'd5:    return ($signed(old) < $signed(opd)) ? old : opd;
      4'd6:    return ($signed(old) > $signed(opd)) ? old : opd;
      4'd7:    return (old < opd) ? old : opd;
      4'd8:    return (old > opd) ? old : opd;
      default: return opd;
    endcase
  endfunction

  // ---------------------------------------------------------------- granted source and register
  // Hart h offers sources 2h (head) and 2h + 1 (second) and owns registers
  // 2h and 2h + 1. The DMA lane offers source 4 over register 4.
  logic        is_writing;
  logic        granted;
  int          src;
  logic [31:0] src_data;
  logic [3:0]  src_mask;
  logic [2:0]  src_freg;
  logic        freg_ok;
  logic [31:0] reg_data;
  logic        reg_ue;
  logic        reg_valid;
  logic [11:0] reg_row;
  logic [38:0] lane_flip;

  always_comb begin
    is_writing = op == OP_WRITE || op == OP_MERGE || op == OP_AMO;
    granted    = req && !init_valid;
    src        = 0;
    for (int s = 0; s < 5; s++) if (wsel[s]) src = s;
    src_data  = wo_data[src*32+:32];
    src_mask  = wo_mask[src*4+:4];
    src_freg  = wo_freg[src*3+:3];
    freg_ok   = (lane < 2) ? freg inside {3'(2 * lane), 3'(2 * lane + 1)} : lane == 2 && freg == 3'd4;
    reg_data  = (freg < 5) ? fill_data[freg*32+:32] : 32'd0;
    reg_ue    = (freg < 5) ? fill_ue[freg] : 1'b0;
    reg_valid = (freg < 5) ? fill_valid[freg] : 1'b0;
    reg_row   = (freg < 5) ? fill_row[freg*12+:12] : 12'd0;
    lane_flip = (lane < 2) ? inj_flip[lane*39+:39] : 39'd0;
  end

  // ---------------------------------------------------------------- fills held by the crossbar
  // A register is held from its FILL grant up to the MERGE or AMO grant that
  // frees it or up to its release. Kept from the requests alone.
  logic [4:0]  held_q;
  logic [4:0]  held_young_q;
  logic [4:0]  frel_q;
  logic [1:0]  held_lane_q [0:4];
  logic [11:0] held_row_q  [0:4];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_young_q <= '0;
      frel_q       <= '0;
    end else begin
      frel_q <= frel;
      for (int k = 0; k < 5; k++) begin
        held_young_q[k] <= granted && op == OP_FILL && freg == k;
        if (granted && op == OP_FILL && freg == k) begin
          held_q[k]      <= 1'b1;
          held_lane_q[k] <= lane;
          held_row_q[k]  <= row;
        end else if (frel[k] || (granted && op inside {OP_MERGE, OP_AMO} && freg == k)) begin
          held_q[k] <= 1'b0;
        end
      end
    end
  end

  logic        reg_held;
  logic        reg_young;
  logic [1:0]  reg_held_lane;
  logic [11:0] reg_held_row;
  logic        reg_released;
  logic        reg_was_released;

  always_comb begin
    reg_held         = (freg < 5) ? held_q[freg] : 1'b0;
    reg_young        = (freg < 5) ? held_young_q[freg] : 1'b0;
    reg_held_lane    = (freg < 5) ? held_lane_q[freg] : 2'd3;
    reg_held_row     = (freg < 5) ? held_row_q[freg] : 12'd0;
    reg_released     = (freg < 5) ? frel[freg] : 1'b0;
    reg_was_released = (freg < 5) ? frel_q[freg] : 1'b0;
  end

  // ---------------------------------------------------------------- request rules
  // A FILL finds its register free with no load pending, and a register is
  // never filled in the cycle of its release. A MERGE or AMO comes two or
  // more cycles after the FILL of its own lane at its row, with no release
  // in between or in its own cycle.
  a_no_req_in_init: assert property (!(req && init_valid));
  a_op_known:       assert property (req |-> op <= OP_AMO);
  a_lane_known:     assert property (req && op inside {OP_FILL, OP_MERGE, OP_AMO} |-> lane < 3 && freg_ok);
  a_fill_free:      assert property (req && op == OP_FILL |-> !reg_valid && !reg_young);
  a_fill_owned:     assert property (req && op == OP_FILL |-> !reg_held);
  a_fill_release:   assert property (req && op == OP_FILL |-> !reg_released);
  a_write_owned:    assert property (req && op inside {OP_MERGE, OP_AMO} |->
                                     reg_held && !reg_young && reg_held_lane == lane && reg_held_row == row);
  a_write_kept:     assert property (req && op inside {OP_MERGE, OP_AMO} |-> !reg_released);
  a_write_filled:   assert property (req && op inside {OP_MERGE, OP_AMO} |-> reg_valid && reg_row == row);

  // ---------------------------------------------------------------- fill register state
  // A held register is loaded by the end of the cycle after its FILL, with
  // its row. Any other register is empty, so a release clears it and drops
  // a load in flight.
  for (genvar k = 0; k < 5; k++) begin : g_held
    a_held_loaded: assert property (held_q[k] && !held_young_q[k] |->
                                    fill_valid[k] && fill_row[k*12+:12] == held_row_q[k]);
    a_free_empty:  assert property (!held_q[k] |-> !fill_valid[k]);
    a_young_empty: assert property (held_young_q[k] |-> !fill_valid[k]);
  end

  // ---------------------------------------------------------------- write select
  a_wsel_onehot:    assert property ($onehot0(wsel));
  a_wsel_write:     assert property ((wsel != 0) == (req && is_writing));
  a_wsel_lane:      assert property (wsel != 0 |-> (lane < 2) ? (src / 2 == lane && src < 4) : src == 4);
  a_wsel_amo:       assert property (req && op == OP_AMO |-> lane < 2 && src == 2 * lane);
  a_write_whole:    assert property (req && op == OP_WRITE |-> src_mask == 4'hf);
  a_wsel_freg:      assert property (req && (op == OP_AMO || (op == OP_MERGE && src_mask != 4'hf))
                                     |-> src_freg == freg);

  // The bank forms the row hits, the write enable and the release of every
  // source before the grant, from the row, operation and register that the
  // source offers, so the selected offer must carry those of the grant.
  a_wsel_row:       assert property (wsel != 0 |-> wo_row[src*12+:12] == row);
  a_wsel_op:        assert property (wsel != 0 |-> wo_op[src*3+:3] == op);
  a_wsel_rel:       assert property (wsel != 0 |-> wo_rel[src*3+:3] == freg);

  // ---------------------------------------------------------------- injection
  a_inj_write:      assert property (inj |-> req && is_writing && lane < 2 && src == 2 * lane);
  a_inj_clean:      assert property (inj && (op == OP_AMO || (op == OP_MERGE && src_mask != 4'hf))
                                     |-> !reg_ue);
  a_inj_double:     assert property (inj |-> inj_double[lane[0]] == ($countones(lane_flip) == 2));

  // ---------------------------------------------------------------- AMO ALUs
  // Both head sources compute in every cycle, and the bank takes a result
  // only for an AMO grant, so every known function is checked always.
  for (genvar h = 0; h < 2; h++) begin : g_alu_ref
    logic [2:0]  head_freg;
    logic [31:0] head_old;
    logic [31:0] head_opd;
    logic [3:0]  head_func;

    always_comb begin
      head_freg = wo_freg[2*h*3+:3];
      head_old  = fill_data[head_freg*32+:32];
      head_opd  = wo_data[2*h*32+:32];
      head_func = wo_func[h*4+:4];
    end

    a_alu: assert property (head_freg inside {3'(2 * h), 3'(2 * h + 1)} && head_func <= 4'd8 &&
                            !$isunknown({head_old, head_opd})
                            |-> g_alu[h].u_alu.result == alu_ref(head_func, head_old, head_opd));
  end

  // ---------------------------------------------------------------- macro access
  // One access per cycle, taken by initialization, the granted agent, a
  // pending write-back or a due scrub read, in that order. A second entry
  // offered at the bank (hold) keeps the write-back and the scrub read out.
  // A merge whose mask has become whole replaces the word and is not poisoned.
  logic [31:0] expect_wdata;
  logic [38:0] expect_cw;
  logic        poison;
  logic        use_init;
  logic        use_agent;
  logic        use_wb;
  logic        use_scrub;

  assign poison = op == OP_MERGE && reg_ue && src_mask != 4'hf;

  always_comb begin
    case (op)
      OP_MERGE: for (int b = 0; b < 4; b++) expect_wdata[b*8+:8] = src_mask[b] ? src_data[b*8+:8] : reg_data[b*8+:8];
      OP_AMO:   expect_wdata = alu_ref(wo_func[lane[0]*4+:4], reg_data, src_data);
      default:  expect_wdata = src_data;
    endcase
    expect_cw = {check_of(expect_wdata) ^ {7{poison}}, expect_wdata} ^ (inj ? lane_flip : 39'd0);
    use_init  = init_valid;
    use_agent = granted && !(op == OP_AMO && reg_ue);
    use_wb    = !req && !init_valid && !hold && wb_valid;
    use_scrub = scrub_ack;
  end

  a_one_access:     assert property ($onehot0({use_init, use_agent, use_wb, use_scrub}) &&
                                     ram_en == (use_init || use_agent || use_wb || use_scrub));
  a_init_write:     assert property (init_valid |-> ram_en && ram_we && ram_addr == init_row && ram_wdata == 39'd0);
  a_agent_row:      assert property (req |-> ram_addr == row);
  a_agent_read:     assert property (req && op inside {OP_READ, OP_FILL} |-> ram_en && !ram_we);
  a_agent_write:    assert property (req && is_writing && !(op == OP_AMO && reg_ue) |->
                                     ram_en && ram_we && ram_wdata == expect_cw);
  a_amo_ue_no_write: assert property (req && op == OP_AMO && reg_ue |-> !ram_en);
  a_poison:         assert property (req && poison |-> ram_wdata[38:32] == ~check_of(ram_wdata[31:0]));

  a_wb_first:       assert property (use_wb |-> ram_en && ram_we && ram_addr == wb_row &&
                                     ram_wdata == {check_of(wb_data), wb_data});
  a_scrub_due:      assert property (!req && !init_valid && !wb_valid && !hold |->
                                     ram_en == scrub_req && !ram_we && (!scrub_req || ram_addr == scrub_row));
  a_scrub_ack:      assert property (scrub_ack == (!req && !init_valid && !wb_valid && !hold && scrub_req));
  a_hold_quiet:     assert property (hold && !req && !init_valid |-> !ram_en);

  // ---------------------------------------------------------------- read pipeline
  logic        expect_valid[1:2];
  logic [2:0]  expect_kind [1:2];
  logic [2:0]  expect_freg [1:2];
  logic [1:0]  expect_agent[1:2];
  logic [11:0] expect_row  [1:2];
  logic [38:0] expect_word [1:2];
  logic        amo_valid   [1:2];
  logic [31:0] amo_data    [1:2];
  logic        amo_ue      [1:2];

  // ---------------------------------------------------------------- copy registers
  // A copy must equal the decoded word at its row. A backdoor change of that
  // row after the copy last saw it is not the bank's doing, so the copy is
  // not held to it until a write to the row brings them together again.
  time fill_read_time[0:4] = '{default: 0};
  time fill_sync     [0:4] = '{default: 0};
  time wb_sync             = 0;
  time read_time           = 0;

  always @(posedge clk) begin
    if (ram_en && !ram_we) read_time <= $time;
    for (int k = 0; k < 5; k++) begin
      if (granted && op == OP_FILL && freg == k) fill_read_time[k] <= $time;
      if (fill_valid[k] && ram_we && ram_addr == fill_row[k*12+:12]) fill_sync[k] <= $time;
    end
    if (expect_valid[1] && expect_kind[1] == OP_FILL && expect_freg[1] < 5) begin
      fill_sync[expect_freg[1]] <= (ram_we && ram_addr == expect_row[1]) ? $time : fill_read_time[expect_freg[1]];
    end
    if (!wb_valid) wb_sync <= read_time;
  end

  for (genvar k = 0; k < 5; k++) begin : g_fill
    logic [40:0] word;
    logic        excused;
    logic        holds;

    always_comb begin
      word    = decode(u_ram.mem_q[fill_row[k*12+:12]]);
      excused = u_ram.bd_time[fill_row[k*12+:12]] >= fill_sync[k];
      holds   = fill_ue[k] == word[40] && (fill_ue[k] || fill_data[k*32+:32] == word[31:0]);
    end

    a_fill_rule:  assert property (fill_valid[k] && !excused |-> holds);
    a_fill_clear: assert property (!fill_valid[k] |-> !fill_ue[k]);
  end

  logic [40:0] wb_word;
  logic        wb_excused;

  always_comb begin
    wb_word    = decode(u_ram.mem_q[wb_row]);
    wb_excused = u_ram.bd_time[wb_row] >= wb_sync;
  end

  a_wb_rule: assert property (wb_valid && !wb_excused |-> !wb_word[40] && wb_word[31:0] == wb_data);

  // ---------------------------------------------------------------- read results
  // Every read is predicted from the model's array at its read edge and
  // checked at the macro output in t + 1 and at the registers in t + 2.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid[1] <= 1'b0;
      expect_valid[2] <= 1'b0;
      amo_valid[1]    <= 1'b0;
      amo_valid[2]    <= 1'b0;
    end else begin
      expect_valid[1] <= ram_en && !ram_we;
      expect_valid[2] <= expect_valid[1];
      amo_valid[1]    <= granted && op == OP_AMO;
      amo_valid[2]    <= amo_valid[1];
    end
  end

  always @(posedge clk) begin
    expect_kind[1]  <= granted ? op : 3'd7;
    expect_freg[1]  <= freg;
    expect_agent[1] <= granted ? agent : SCRUBBER;
    expect_row[1]   <= ram_addr;
    expect_word[1]  <= u_ram.mem_q[ram_addr];
    amo_data[1]     <= reg_data;
    amo_ue[1]       <= reg_ue;
    expect_kind[2]  <= expect_kind[1];
    expect_freg[2]  <= expect_freg[1];
    expect_agent[2] <= expect_agent[1];
    expect_row[2]   <= expect_row[1];
    expect_word[2]  <= expect_word[1];
    amo_data[2]     <= amo_data[1];
    amo_ue[2]       <= amo_ue[1];
  end

  logic [40:0] read_word;
  assign read_word = decode(expect_word[2]);

  a_macro_data:  assert property (expect_valid[1] |-> ram_rdata == expect_word[1]);
  a_read_data:   assert property (expect_valid[2] && expect_kind[2] == OP_READ |->
                                  rue == read_word[40] && (rue || rdata == read_word[31:0]));
  a_amo_return:  assert property (amo_valid[2] |-> rue == amo_ue[2] && rdata == amo_data[2]);
  a_rdata_holds: assert property (!(expect_valid[1] && expect_kind[1] == OP_READ) && !amo_valid[1] |=>
                                  $stable(rdata) && $stable(rue));
  a_err_flags:   assert property (err_ce == (expect_valid[2] && read_word[39]) &&
                                  err_ue == (expect_valid[2] && read_word[40]));
  a_err_fields:  assert property (err_ce || err_ue |->
                                  err_syndrome == read_word[38:32] && err_row == expect_row[2] &&
                                  err_agent == expect_agent[2]);

  // ---------------------------------------------------------------- cover points
  c_fill_merge:    cover property (req && op == OP_FILL ##2 req && op == OP_MERGE);
  c_fill_amo:      cover property (req && op == OP_FILL ##2 req && op == OP_AMO);
  c_write_in_load: cover property (req && op == OP_FILL ##1 req && is_writing && row == $past(row));
  c_poison:        cover property (req && poison);
  c_whole_over_ue: cover property (req && op == OP_MERGE && reg_ue && src_mask == 4'hf);
  c_amo_ue:        cover property (req && op == OP_AMO && reg_ue);
  c_wb_write:      cover property (use_wb);
  c_wb_cancel:     cover property (wb_valid && ram_we && ram_addr == wb_row && (req || init_valid));
  c_scrub:         cover property (scrub_ack);
  c_init_follow:   cover property (init_valid && |fill_valid);
  c_inj:           cover property (inj && $countones(lane_flip) == 2);
  c_read_after_w:  cover property (req && is_writing ##1 req && op == OP_READ && row == $past(row));
  c_scrub_ce:      cover property (err_ce && expect_kind[2] == 3'd7);
  c_scrub_ue:      cover property (err_ue && expect_kind[2] == 3'd7);
  c_wb_loaded:     cover property ($rose(wb_valid));
  c_two_regs_h0:   cover property (fill_valid[0] && fill_valid[1]);
  c_two_regs_h1:   cover property (fill_valid[2] && fill_valid[3]);
  c_second_write:  cover property (wsel[1] || wsel[3]);
  c_second_merge:  cover property (req && op == OP_MERGE && (wsel[1] || wsel[3]));
  c_hold_wb:       cover property (hold && !req && !init_valid && wb_valid);
  c_hold_scrub:    cover property (hold && !req && !init_valid && !wb_valid && scrub_req);
  c_release_held:  cover property (|(frel & fill_valid));
  c_release_load:  cover property (|(frel & held_young_q));
  c_refill:        cover property (req && op == OP_FILL && reg_was_released);

endmodule

bind crw_bank crw_bank_chk u_bank_chk (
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
    .fill_valid  (fill_valid_q),
    .fill_ue     (fill_ue_q),
    .fill_row    (fill_row_q),
    .fill_data   (fill_data_q),
    .wb_valid    (wb_valid_q),
    .wb_row      (wb_row_q),
    .wb_data     (wb_data_q),
    .ram_en      (ram_en),
    .ram_we      (ram_we),
    .ram_addr    (ram_addr),
    .ram_wdata   (ram_wdata),
    .ram_rdata   (ram_rdata)
);
