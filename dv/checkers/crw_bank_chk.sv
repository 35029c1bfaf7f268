// ============================================================================
// crw_bank_chk.sv : Bound assertions for the bank controller
// ============================================================================

module crw_bank_chk (
    input logic        clk,
    input logic        rst_ni,
    input logic        req,
    input logic [2:0]  op,
    input logic [1:0]  lane,
    input logic [1:0]  agent,
    input logic [11:0] row,
    input logic [31:0] wdata,
    input logic [3:0]  wmask,
    input logic        inj,
    input logic [77:0] inj_flip,
    input logic [1:0]  inj_double,
    input logic [31:0] amo_old,
    input logic [31:0] amo_result,
    input logic [31:0] rdata,
    input logic        rue,
    input logic        scrub_req,
    input logic [11:0] scrub_row,
    input logic        scrub_ack,
    input logic        init_valid,
    input logic [11:0] init_row,
    input logic        err_ce,
    input logic        err_ue,
    input logic [6:0]  err_syndrome,
    input logic [11:0] err_row,
    input logic [1:0]  err_agent,
    input logic [2:0]  fill_valid,
    input logic [2:0]  fill_ue,
    input logic [35:0] fill_row,
    input logic [95:0] fill_data,
    input logic        wb_valid,
    input logic [11:0] wb_row,
    input logic [31:0] wb_data,
    input logic        ram_en,
    input logic        ram_we,
    input logic [11:0] ram_addr,
    input logic [38:0] ram_wdata,
    input logic [38:0] ram_rdata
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

  // ---------------------------------------------------------------- lane views
  logic [31:0] lane_data;
  logic        lane_ue;
  logic        lane_valid;
  logic [11:0] lane_row;
  logic [38:0] lane_flip;
  logic        is_writing;

  always_comb begin
    lane_data  = (lane < 3) ? fill_data[lane*32+:32] : 32'd0;
    lane_ue    = (lane < 3) ? fill_ue[lane] : 1'b0;
    lane_valid = (lane < 3) ? fill_valid[lane] : 1'b0;
    lane_row   = (lane < 3) ? fill_row[lane*12+:12] : 12'd0;
    lane_flip  = (lane < 2) ? inj_flip[lane*39+:39] : 39'd0;
    is_writing = op == OP_WRITE || op == OP_MERGE || op == OP_AMO;
  end

  // ---------------------------------------------------------------- request rules
  a_no_req_in_init: assert property (!(req && init_valid));
  a_op_known:       assert property (req |-> op <= OP_AMO);
  a_lane_known:     assert property (req && op inside {OP_FILL, OP_MERGE, OP_AMO} |-> lane < 3);
  a_fill_lane_free: assert property (req && op == OP_FILL |-> !lane_valid);
  a_fill_gap:       assert property (req && op == OP_FILL |=> !(req && op == OP_FILL && lane == $past(lane)));
  a_write_filled:   assert property (req && op inside {OP_MERGE, OP_AMO} |-> lane_valid && lane_row == row);
  a_inj_write:      assert property (inj |-> req && is_writing && lane < 2);
  a_inj_clean:      assert property (inj && (op == OP_AMO || (op == OP_MERGE && wmask != 4'hf))
                                     |-> !lane_ue);
  a_inj_double:     assert property (inj |-> inj_double[lane[0]] == ($countones(lane_flip) == 2));

  // ---------------------------------------------------------------- macro access
  // One access per cycle, taken by initialization, the granted agent, a
  // pending write-back or a due scrub read, in that order.
  // A merge whose mask has become whole replaces the word and is not poisoned.
  logic [31:0] expect_wdata;
  logic [38:0] expect_cw;
  logic        poison;

  assign poison = op == OP_MERGE && lane_ue && wmask != 4'hf;

  always_comb begin
    case (op)
      OP_MERGE: for (int b = 0; b < 4; b++) expect_wdata[b*8+:8] = wmask[b] ? wdata[b*8+:8] : lane_data[b*8+:8];
      OP_AMO:   expect_wdata = amo_result;
      default:  expect_wdata = wdata;
    endcase
    expect_cw = {check_of(expect_wdata) ^ {7{poison}}, expect_wdata} ^ (inj ? lane_flip : 39'd0);
  end

  a_init_write:     assert property (init_valid |-> ram_en && ram_we && ram_addr == init_row && ram_wdata == 39'd0);
  a_agent_row:      assert property (req |-> ram_addr == row);
  a_agent_read:     assert property (req && op inside {OP_READ, OP_FILL} |-> ram_en && !ram_we);
  a_agent_write:    assert property (req && is_writing && !(op == OP_AMO && lane_ue) |->
                                     ram_en && ram_we && ram_wdata == expect_cw);
  a_amo_ue_no_write: assert property (req && op == OP_AMO && lane_ue |-> !ram_en);
  a_poison:         assert property (req && poison |-> ram_wdata[38:32] == ~check_of(ram_wdata[31:0]));
  a_amo_old:        assert property (req && op == OP_AMO |-> amo_old == lane_data);

  a_wb_first:       assert property (!req && !init_valid && wb_valid |->
                                     ram_en && ram_we && ram_addr == wb_row &&
                                     ram_wdata == {check_of(wb_data), wb_data});
  a_scrub_due:      assert property (!req && !init_valid && !wb_valid |->
                                     ram_en == scrub_req && !ram_we && (!scrub_req || ram_addr == scrub_row));
  a_scrub_ack:      assert property (scrub_ack == (!req && !init_valid && !wb_valid && scrub_req));
  a_scrub_idle:     assert property (scrub_ack |-> !req && !init_valid);

  // ---------------------------------------------------------------- read pipeline
  logic        expect_valid[1:2];
  logic [2:0]  expect_kind [1:2];
  logic [1:0]  expect_lane [1:2];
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
  time fill_read_time[0:2] = '{default: 0};
  time fill_sync     [0:2] = '{default: 0};
  time wb_sync             = 0;
  time read_time           = 0;

  always @(posedge clk) begin
    if (ram_en && !ram_we) read_time <= $time;
    for (int k = 0; k < 3; k++) begin
      if (req && !init_valid && op == OP_FILL && lane == k) fill_read_time[k] <= $time;
      if (fill_valid[k] && ram_we && ram_addr == fill_row[k*12+:12]) fill_sync[k] <= $time;
    end
    if (expect_valid[1] && expect_kind[1] == OP_FILL) begin
      fill_sync[expect_lane[1]] <= (ram_we && ram_addr == expect_row[1]) ? $time : fill_read_time[expect_lane[1]];
    end
    if (!wb_valid) wb_sync <= read_time;
  end

  for (genvar k = 0; k < 3; k++) begin : g_fill
    logic [40:0] word;
    logic        excused;
    logic        holds;

    always_comb begin
      word    = decode(u_ram.mem_q[fill_row[k*12+:12]]);
      excused = u_ram.bd_time[fill_row[k*12+:12]] >= fill_sync[k];
      holds   = fill_ue[k] == word[40] && (fill_ue[k] || fill_data[k*32+:32] == word[31:0]);
    end

    a_fill_rule: assert property (fill_valid[k] && !excused |-> holds);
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
      amo_valid[1]    <= req && !init_valid && op == OP_AMO;
      amo_valid[2]    <= amo_valid[1];
    end
  end

  always @(posedge clk) begin
    expect_kind[1]  <= (req && !init_valid) ? op : 3'd7;
    expect_lane[1]  <= lane;
    expect_agent[1] <= (req && !init_valid) ? agent : SCRUBBER;
    expect_row[1]   <= ram_addr;
    expect_word[1]  <= u_ram.mem_q[ram_addr];
    amo_data[1]     <= lane_data;
    amo_ue[1]       <= lane_ue;
    expect_kind[2]  <= expect_kind[1];
    expect_lane[2]  <= expect_lane[1];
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
  c_whole_over_ue: cover property (req && op == OP_MERGE && lane_ue && wmask == 4'hf);
  c_amo_ue:        cover property (req && op == OP_AMO && lane_ue);
  c_wb_write:      cover property (!req && !init_valid && wb_valid);
  c_wb_cancel:     cover property (wb_valid && ram_we && ram_addr == wb_row && (req || init_valid));
  c_scrub:         cover property (scrub_ack);
  c_init_follow:   cover property (init_valid && |fill_valid);
  c_inj:           cover property (inj && $countones(lane_flip) == 2);
  c_read_after_w:  cover property (req && is_writing ##1 req && op == OP_READ && row == $past(row));
  c_scrub_ce:      cover property (err_ce && expect_kind[2] == 3'd7);
  c_scrub_ue:      cover property (err_ue && expect_kind[2] == 3'd7);
  c_wb_loaded:     cover property ($rose(wb_valid));

endmodule

bind crw_bank crw_bank_chk u_bank_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .req         (req),
    .op          (op),
    .lane        (lane),
    .agent       (agent),
    .row         (row),
    .wdata       (wdata),
    .wmask       (wmask),
    .inj         (inj),
    .inj_flip    (inj_flip),
    .inj_double  (inj_double),
    .amo_old     (amo_old),
    .amo_result  (amo_result),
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
