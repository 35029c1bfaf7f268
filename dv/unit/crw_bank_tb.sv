// ============================================================================
// crw_bank_tb.sv : Bank controller unit testbench against a bank model
// ============================================================================

// Testbench arithmetic mixes widths freely.
/* verilator lint_off WIDTH */

module crw_bank_tb;

  localparam logic [2:0] OP_READ  = 3'd0;
  localparam logic [2:0] OP_FILL  = 3'd1;
  localparam logic [2:0] OP_WRITE = 3'd2;
  localparam logic [2:0] OP_MERGE = 3'd3;
  localparam logic [2:0] OP_AMO   = 3'd4;
  localparam logic [2:0] OP_NONE  = 3'd7;
  localparam logic [1:0] SCRUBBER = 2'd3;
  localparam int         ROWS     = 4096;

  // ---------------------------------------------------------------- clock and reset
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  always #5 clk = ~clk;

  longint cycle;
  int     errors;
  int     max_print = 50;
  int     events[string];
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= max_print) $display("ERROR: crw_bank_tb: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void count(string name);
    if (events.exists(name)) events[name]++;
    else events[name] = 1;
  endfunction

  // ---------------------------------------------------------------- reference code
  `include "crw_ecc_ref.svh"

  typedef struct packed {
    logic        ce;
    logic        ue;
    logic [6:0]  syndrome;
    logic [31:0] data;
  } decoded_t;

  function automatic decoded_t ref_decode(input logic [38:0] cw);
    decoded_t d;
    d.syndrome = crw_ecc_ref_syndrome(cw);
    d.data     = crw_ecc_ref_data(cw);
    d.ce       = crw_ecc_ref_ce(cw);
    d.ue       = crw_ecc_ref_ue(cw);
    return d;
  endfunction

  // AMO results from the instruction definitions.
  function automatic logic [31:0] alu(input logic [31:0] old_value, input logic [31:0] operand,
                                      input logic [3:0] func);
    case (func)
      4'd1:    alu = old_value + operand;
      4'd2:    alu = old_value ^ operand;
      4'd3:    alu = old_value & operand;
      4'd4:    alu = old_value | operand;
      4'd5:    alu = ($signed(old_value) < $signed(operand)) ? old_value : operand;
      4'd6:    alu = ($signed(old_value) < $signed(operand)) ? operand : old_value;
      4'd7:    alu = (old_value < operand) ? old_value : operand;
      4'd8:    alu = (old_value < operand) ? operand : old_value;
      default: alu = operand;
    endcase
  endfunction

  // ---------------------------------------------------------------- code units alone
  logic [31:0] enc_data;
  logic [6:0]  enc_check;
  logic [38:0] dec_codeword;
  logic [31:0] dec_data;
  logic        dec_ce;
  logic        dec_ue;
  logic [6:0]  dec_syndrome;

  crw_ecc_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  crw_ecc_dec u_dec (
      .codeword(dec_codeword),
      .data    (dec_data),
      .ce      (dec_ce),
      .ue      (dec_ue),
      .syndrome(dec_syndrome)
  );

  task automatic check_decoder(input logic [38:0] cw, input string what);
    decoded_t d;
    d = ref_decode(cw);
    dec_codeword = cw;
    #1;
    if (dec_syndrome !== d.syndrome || dec_ce !== d.ce || dec_ue !== d.ue || (!d.ue && dec_data !== d.data))
      fail($sformatf("decoder, %s: codeword %h gave syndrome %h ce %b ue %b data %h, expected %h %b %b %h",
                     what, cw, dec_syndrome, dec_ce, dec_ue, dec_data, d.syndrome, d.ce, d.ue, d.data));
  endtask

  task automatic test_code(input int words);
    logic [38:0] cw;
    int          a;
    int          b;
    for (int w = 0; w < words; w++) begin
      enc_data = (w == 0) ? 32'd0 : (w == 1) ? 32'hffff_ffff : $urandom;
      #1;
      if (enc_check !== crw_ecc_ref_check(enc_data))
        fail($sformatf("encoder: data %h gave %h, expected %h", enc_data, enc_check, crw_ecc_ref_check(enc_data)));
      cw = {enc_check, enc_data};
      check_decoder(cw, "clean");
      if (dec_ce || dec_ue || dec_data !== enc_data) fail($sformatf("clean word %h not clean", cw));

      // every single flip
      for (int i = 0; i < 39; i++) begin
        check_decoder(cw ^ (39'd1 << i), "one flip");
        if (!dec_ce || dec_ue || dec_data !== enc_data || dec_syndrome !== crw_ecc_ref_column(i))
          fail($sformatf("flip of bit %0d in %h not corrected", i, cw));
        count("code: single flip");
      end

      // every double flip of the first words, random pairs of the others
      for (int n = 0; n < ((w < 4) ? 39 * 38 : 60); n++) begin
        if (w < 4) begin
          a = n / 38;
          b = n % 38;
          if (b >= a) b++;
        end else begin
          a = $urandom_range(38);
          do b = $urandom_range(38); while (b == a);
        end
        check_decoder(cw ^ (39'd1 << a) ^ (39'd1 << b), "two flips");
        if (dec_ce || !dec_ue) fail($sformatf("flips of bits %0d and %0d in %h not detected", a, b, cw));
        count("code: double flip");
      end

      // poison
      check_decoder(cw ^ {7'h7f, 32'd0}, "poison");
      if (!dec_ue || dec_syndrome !== 7'h7f) fail($sformatf("poisoned %h not uncorrectable", cw));

      // any word
      check_decoder({$urandom, $urandom}, "random");
    end
  endtask

  // ---------------------------------------------------------------- DUT
  logic        req;
  logic [2:0]  op;
  logic [1:0]  lane;
  logic [1:0]  agent;
  logic [11:0]  row;
  logic [2:0]   freg;
  logic [4:0]   wsel;
  logic [159:0] wo_data;
  logic [19:0]  wo_mask;
  logic [14:0]  wo_freg;
  logic [7:0]   wo_func;
  logic [59:0]  wo_row;
  logic [14:0]  wo_op;
  logic [14:0]  wo_rel;
  logic         inj;
  logic [77:0]  inj_flip;
  logic [1:0]   inj_double;
  logic         hold;
  logic [4:0]   frel;
  logic [31:0]  rdata;
  logic         rue;
  logic [4:0]   fill_ue;
  logic        scrub_req;
  logic [11:0] scrub_row;
  logic        scrub_ack;
  logic        init_valid;
  logic [11:0] init_row;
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

  // ---------------------------------------------------------------- stimulus of one cycle
  typedef struct {
    logic        req;
    logic [2:0]  op;
    logic [1:0]  lane;
    logic [1:0]  agent;
    logic [11:0] row;
    logic [2:0]  freg;
    logic [4:0]  wsel;
    logic [159:0] wo_data;
    logic [19:0] wo_mask;
    logic [14:0] wo_freg;
    logic [7:0]  wo_func;
    logic        inj;
    logic [77:0] inj_flip;
    logic [1:0]  inj_double;
    logic        hold;
    logic [4:0]  frel;
    logic        scrub_req;
    logic [11:0] scrub_row;
    logic        init_valid;
    logic [11:0] init_row;
    logic [38:0] bd_flip;   // backdoor flips of bd_row before the cycle
    logic [11:0] bd_row;
    logic        bd_put;    // backdoor write of bd_word before the flips
    logic [38:0] bd_word;
  } stim_t;

  stim_t plan[$];

  int p_hold;

  // Every source offers a word in every cycle, granted or not.
  function automatic stim_t idle();
    stim_t s;
    s            = '{default: '0};
    s.op         = $urandom_range(7);
    s.lane       = $urandom;
    s.agent      = $urandom;
    s.row        = $urandom;
    s.freg       = $urandom;
    s.wo_data    = {$urandom, $urandom, $urandom, $urandom, $urandom};
    s.wo_mask    = $urandom;
    s.wo_freg    = $urandom;
    s.wo_func    = $urandom;
    s.inj_flip   = {$urandom, $urandom, $urandom};
    s.inj_double = $urandom;
    s.hold       = $urandom_range(99) < p_hold;
    s.scrub_row  = $urandom;
    s.init_row   = $urandom;
    return s;
  endfunction

  function automatic logic [3:0] partial_mask();
    return $urandom_range(3) ? 4'(1 << $urandom_range(3)) : 4'($urandom_range(14, 1));
  endfunction

  // An access of fill register f (hart f / 2 register f % 2, DMA register
  // 4). A write of a hart comes from its head or its second source, and an
  // AMO from its head.
  function automatic stim_t access(input logic [2:0] kind, input int f, input int r);
    stim_t s;
    int    src;
    s       = idle();
    s.req   = 1'b1;
    s.op    = kind;
    s.freg  = f;
    s.lane  = f / 2;
    s.agent = f / 2;
    s.row   = r;
    if (kind inside {OP_WRITE, OP_MERGE, OP_AMO}) begin
      src = (f == 4) ? 4 : (kind == OP_AMO || $urandom_range(1)) ? f / 2 * 2 : f / 2 * 2 + 1;
      s.wsel                = 5'(1 << src);
      s.wo_mask[src*4+:4]   = (kind == OP_MERGE && $urandom_range(4) != 0) ? partial_mask() : 4'hf;
      if (kind == OP_AMO || s.wo_mask[src*4+:4] != 4'hf || $urandom_range(1)) s.wo_freg[src*3+:3] = f;
      if (kind == OP_AMO) s.wo_func[(f/2)*4+:4] = $urandom_range(8);
    end
    return s;
  endfunction

  // Moves the offer of a hart's second source to its head.
  function automatic stim_t from_head(input stim_t s);
    int h;
    h = s.lane;
    if (h < 2 && s.wsel[2*h+1]) begin
      s.wo_data[2*h*32+:32] = s.wo_data[(2*h+1)*32+:32];
      s.wo_mask[2*h*4+:4]   = s.wo_mask[(2*h+1)*4+:4];
      s.wo_freg[2*h*3+:3]   = s.wo_freg[(2*h+1)*3+:3];
      s.wsel                = 5'(1 << (2 * h));
    end
    return s;
  endfunction

  function automatic logic [38:0] flip_bits(input int bits);
    int a;
    int b;
    a = $urandom_range(38);
    do b = $urandom_range(38); while (b == a);
    flip_bits = (bits == 0) ? 39'd0 : (bits == 1) ? (39'd1 << a) : ((39'd1 << a) | (39'd1 << b));
  endfunction

  function automatic stim_t with_inj(input stim_t s, input int bits);
    logic [38:0] mask;
    s                             = from_head(s);
    mask                          = flip_bits(bits);
    s.inj                         = 1'b1;
    s.inj_flip[s.lane[0]*39+:39]  = mask;
    s.inj_double[s.lane[0]]       = bits == 2;
    s.inj_double[!s.lane[0]]      = $urandom_range(1);
    return s;
  endfunction

  // ---------------------------------------------------------------- bank model
  logic [38:0] m_mem      [ROWS];
  logic        m_fill_valid[5];
  logic [11:0] m_fill_row [5];
  logic [31:0] m_fill_data[5];
  logic        m_fill_ue  [5];
  logic        m_wb_valid;
  logic [11:0] m_wb_row;
  logic [31:0] m_wb_data;

  // a read made in the last cycle, and the results due now and next cycle
  typedef struct {
    logic        valid;
    logic [2:0]  kind;       // READ, FILL, AMO or NONE for a scrub read
    logic [2:0]  freg;
    logic [1:0]  agent;
    logic [11:0] row;
    decoded_t    word;
    logic [31:0] amo_data;
    logic        amo_ue;
  } result_t;

  result_t     due_next;
  result_t     due_now;
  logic [31:0] last_rdata;
  logic        last_rue;
  int          written_row;

  // register protocol: stimulus index of the fill, or -1
  int          stim_index;
  int          lane_fill_at[5];
  int          lane_fill_row[5];
  int          refill_reg;
  logic [4:0]  last_frel;

  function automatic void model_reset();
    for (int k = 0; k < 5; k++) begin
      m_fill_valid[k]  = 1'b0;
      lane_fill_at[k]  = -1;
    end
    refill_reg     = -1;
    last_frel      = '0;
    m_wb_valid     = 1'b0;
    due_next.valid = 1'b0;
    due_now.valid  = 1'b0;
  endfunction

  // One posedge: the cycle's stimulus against the model state before it.
  task automatic model_step(input stim_t s);
    logic        w_valid;
    logic [11:0] w_row;
    logic [31:0] w_data;
    logic [38:0] w_cw;
    logic        scrub_read;
    result_t     made;
    decoded_t    w_word;

    // results due in this cycle
    if (due_now.valid && (due_now.kind == OP_READ || due_now.kind == OP_AMO)) begin
      logic        want_ue;
      logic [31:0] want_data;
      want_ue   = (due_now.kind == OP_READ) ? due_now.word.ue : due_now.amo_ue;
      want_data = (due_now.kind == OP_READ) ? due_now.word.data : due_now.amo_data;
      if (rue !== want_ue || (!want_ue && rdata !== want_data))
        fail($sformatf("%s row %h: rdata %h rue %b, expected %h %b", due_now.kind == OP_READ ? "READ" : "AMO",
                       due_now.row, rdata, rue, want_data, want_ue));
    end else if (rdata !== last_rdata || rue !== last_rue) begin
      fail("output register changed without a read");
    end
    begin
      logic read_due;
      read_due = due_now.valid && due_now.kind != OP_AMO;
      if (err_ce !== (read_due && due_now.word.ce) || err_ue !== (read_due && due_now.word.ue))
        fail($sformatf("error event ce %b ue %b, expected %b %b", err_ce, err_ue,
                       read_due && due_now.word.ce, read_due && due_now.word.ue));
      else if (read_due && (due_now.word.ce || due_now.word.ue) &&
               (err_syndrome !== due_now.word.syndrome || err_row !== due_now.row || err_agent !== due_now.agent))
        fail($sformatf("error fields %h %h %0d, expected %h %h %0d", err_syndrome, err_row, err_agent,
                       due_now.word.syndrome, due_now.row, due_now.agent));
      if (read_due && due_now.word.ce) count("CE read");
      if (read_due && due_now.word.ue) count("UE read");
    end
    last_rdata = rdata;
    last_rue   = rue;
    for (int k = 0; k < 5; k++) begin
      if (fill_ue[k] !== (m_fill_valid[k] && m_fill_ue[k]))
        fail($sformatf("fill_ue of register %0d is %b, expected %b", k, fill_ue[k], m_fill_valid[k] && m_fill_ue[k]));
      if (dut.fill_valid_q[k] !== m_fill_valid[k])
        fail($sformatf("fill register %0d valid is %b, expected %b", k, dut.fill_valid_q[k], m_fill_valid[k]));
    end
    if (m_fill_valid[0] && m_fill_valid[1] || m_fill_valid[2] && m_fill_valid[3]) count("two fills held by one hart");

    // the macro access of this cycle
    w_valid    = 1'b0;
    w_row      = 0;
    w_data     = 0;
    w_cw       = 0;
    scrub_read = 1'b0;
    made       = '{default: '0};
    if (s.init_valid) begin
      w_valid = 1'b1;
      w_row   = s.init_row;
      w_cw    = 39'd0;
      count("init write");
    end else if (s.req) begin
      int          src;
      logic [31:0] src_data;
      logic [3:0]  src_mask;
      src = 0;
      for (int i = 0; i < 5; i++) if (s.wsel[i]) src = i;
      src_data = s.wo_data[src*32+:32];
      src_mask = s.wo_mask[src*4+:4];
      case (s.op)
        OP_READ, OP_FILL: begin
          made.valid = 1'b1;
          made.kind  = s.op;
          made.freg  = s.freg;
          made.agent = s.agent;
          made.row   = s.row;
          made.word  = ref_decode(m_mem[s.row]);
        end
        OP_WRITE: begin
          w_valid = 1'b1;
          w_data  = src_data;
          count($sformatf("WRITE from source %0d", src));
        end
        OP_MERGE: begin
          w_valid = 1'b1;
          for (int b = 0; b < 4; b++)
            w_data[b*8+:8] = src_mask[b] ? src_data[b*8+:8] : m_fill_data[s.freg][b*8+:8];
          count(!m_fill_ue[s.freg] ? "MERGE" : src_mask == 4'hf ? "MERGE whole over UE" : "MERGE poisoned");
          count($sformatf("MERGE from source %0d", src));
        end
        OP_AMO: begin
          logic [3:0] fn;
          fn            = s.wo_func[s.lane[0]*4+:4];
          made.valid    = 1'b1;
          made.kind     = OP_AMO;
          made.amo_data = m_fill_data[s.freg];
          made.amo_ue   = m_fill_ue[s.freg];
          w_valid       = !m_fill_ue[s.freg];
          w_data        = alu(m_fill_data[s.freg], src_data, fn);
          count(m_fill_ue[s.freg] ? "AMO over UE" : "AMO");
          if (!m_fill_ue[s.freg]) count($sformatf("AMO function %0d", fn));
        end
        default: ;
      endcase
      if (w_valid) begin
        w_row = s.row;
        w_cw  = crw_ecc_ref_encode(w_data);
        // a merge whose mask has become whole replaces the word
        if (s.op == OP_MERGE && m_fill_ue[s.freg] && src_mask != 4'hf) w_cw[38:32] = ~w_cw[38:32];
        if (s.inj) begin
          w_cw ^= s.inj_flip[s.lane[0]*39+:39];
          count($sformatf("injection of %0d bits", $countones(s.inj_flip[s.lane[0]*39+:39])));
        end
      end
    end else if (s.hold) begin
      if (m_wb_valid) count("hold over a write-back");
      else if (s.scrub_req) count("hold over a scrub read");
    end else if (m_wb_valid) begin
      w_valid = 1'b1;
      w_row   = m_wb_row;
      w_data  = m_wb_data;
      w_cw    = crw_ecc_ref_encode(m_wb_data);
      count("write-back written");
    end else if (s.scrub_req) begin
      scrub_read = 1'b1;
      made.valid = 1'b1;
      made.kind  = OP_NONE;
      made.agent = SCRUBBER;
      made.row   = s.scrub_row;
      made.word  = ref_decode(m_mem[s.scrub_row]);
      count("scrub read");
    end
    if (scrub_ack !== scrub_read) fail($sformatf("scrub_ack %b, expected %b", scrub_ack, scrub_read));
    w_word = ref_decode(w_cw);

    // fill and write-back registers
    if (s.req && s.op == OP_FILL && last_frel[s.freg]) count("FILL in the cycle after a release");
    last_frel = s.frel;
    for (int k = 0; k < 5; k++) begin
      if (s.frel[k]) begin
        if (due_next.valid && due_next.kind == OP_FILL && due_next.freg == k) count("release of a fill in flight");
        else if (m_fill_valid[k]) count("release of a loaded fill");
        else count("release of a free register");
      end
      if (s.frel[k] || (s.req && (s.op == OP_MERGE || s.op == OP_AMO) && s.freg == k)) begin
        m_fill_valid[k] = 1'b0;
      end else if (due_next.valid && due_next.kind == OP_FILL && due_next.freg == k) begin
        m_fill_valid[k] = 1'b1;
        m_fill_row[k]   = due_next.row;
        if (w_valid && w_row == due_next.row) begin
          m_fill_data[k] = w_data;
          m_fill_ue[k]   = w_word.ue;
          count("write in the loading cycle of a fill");
        end else begin
          m_fill_data[k] = due_next.word.data;
          m_fill_ue[k]   = due_next.word.ue;
        end
      end else if (m_fill_valid[k] && w_valid && w_row == m_fill_row[k]) begin
        m_fill_data[k] = w_data;
        m_fill_ue[k]   = w_word.ue;
        count(s.init_valid ? "initialization over a fill" : "write over a held fill");
      end
    end
    if (due_next.valid && due_next.kind != OP_AMO && due_next.word.ce && !m_wb_valid) begin
      if (w_valid && w_row == due_next.row) begin
        count("write-back cancelled in its loading cycle");
      end else begin
        m_wb_valid = 1'b1;
        m_wb_row   = due_next.row;
        m_wb_data  = due_next.word.data;
        count("write-back loaded");
      end
    end else if (m_wb_valid && w_valid && w_row == m_wb_row && (s.req || s.init_valid)) begin
      m_wb_valid = 1'b0;
      count("write-back emptied by a write");
    end else if (m_wb_valid && w_valid && w_row == m_wb_row) begin
      m_wb_valid = 1'b0;
    end

    if (w_valid) begin
      m_mem[w_row] = w_cw;
      written_row  = w_row;
    end
    due_now  = due_next;
    due_next = made;
  endtask

  // ---------------------------------------------------------------- random stimulus
  int p_req;
  int p_write_op;
  int p_inj;
  int p_flip;
  int p_scrub;
  int p_rel;
  int row_span;
  int row_base;

  function automatic int pick_row();
    return (row_base + $urandom_range(row_span - 1)) % ROWS;
  endfunction

  // Releases some held registers and now and then a free one, never the
  // register that the access of the cycle names.
  function automatic stim_t with_releases(input stim_t s);
    for (int k = 0; k < 5; k++) begin
      if (s.req && s.op inside {OP_FILL, OP_MERGE, OP_AMO} && s.freg == k) continue;
      if (lane_fill_at[k] >= 0 ? $urandom_range(99) < p_rel : $urandom_range(199) == 0) s.frel[k] = 1'b1;
    end
    return s;
  endfunction

  function automatic stim_t random_stim();
    stim_t s;
    int    choice;
    int    k;
    s             = idle();
    s.scrub_req   = $urandom_range(99) < p_scrub;
    s.scrub_row   = pick_row();
    if ($urandom_range(99) < p_flip) begin
      s.bd_row  = pick_row();
      s.bd_flip = flip_bits($urandom_range(1, 2));
    end

    // a register taken back in the last cycle is filled for its new owner
    if (refill_reg >= 0 && lane_fill_at[refill_reg] < 0) begin
      s           = access(OP_FILL, refill_reg, pick_row());
      s.scrub_req = $urandom_range(99) < p_scrub;
      s.scrub_row = pick_row();
      refill_reg  = -1;
      return with_releases(s);
    end
    refill_reg = -1;
    if ($urandom_range(99) >= p_req) return with_releases(s);

    // a register whose fill is due for its write grant goes first half the time
    k = $urandom_range(4);
    if (lane_fill_at[k] >= 0 && stim_index >= lane_fill_at[k] + 2 && $urandom_range(1)) begin
      s = access((k < 4 && $urandom_range(2) == 0) ? OP_AMO : OP_MERGE, k, lane_fill_row[k]);
      s.scrub_req = $urandom_range(99) < p_scrub;
      s.scrub_row = pick_row();
      if (k < 4 && !m_fill_ue[k] && $urandom_range(99) < p_inj) s = with_inj(s, $urandom_range(2));
      return with_releases(s);
    end
    choice = $urandom_range(99);
    if (choice < p_write_op) begin
      s = access(OP_WRITE, k, pick_row());
      if (k < 4 && $urandom_range(99) < p_inj) s = with_inj(s, $urandom_range(2));
    end else if (choice < p_write_op + 25 && lane_fill_at[k] < 0) begin
      s = access(OP_FILL, k, pick_row());
    end else if (choice < p_write_op + 25 && $urandom_range(3) == 0) begin
      // a held register is taken back for another entry
      s          = access(OP_READ, k, pick_row());
      s.frel[k]  = 1'b1;
      refill_reg = k;
    end else begin
      s = access(OP_READ, k, pick_row());
    end
    s.scrub_req = $urandom_range(99) < p_scrub;
    s.scrub_row = pick_row();
    return with_releases(s);
  endfunction

  task automatic draw_knobs();
    p_req      = $urandom_range(95, 30);
    p_write_op = $urandom_range(50, 15);
    p_inj      = $urandom_range(1) ? 0 : 10;
    p_flip     = $urandom_range(8);
    p_scrub    = $urandom_range(2) * 40;
    p_hold     = $urandom_range(2) * 15;
    p_rel      = $urandom_range(2) * 3;
    row_span   = $urandom_range(1) ? $urandom_range(6, 1) : ROWS;
    row_base   = $urandom_range(ROWS - 1);
  endtask

  // ---------------------------------------------------------------- driver
  task automatic drive(input stim_t s);
    if (s.bd_put) begin
      dut.u_ram.bd_write(s.bd_row, s.bd_word);
      m_mem[s.bd_row] = s.bd_word;
      count("backdoor write");
    end
    if (s.bd_flip != 0) begin
      for (int i = 0; i < 39; i++) begin
        if (s.bd_flip[i]) begin
          dut.u_ram.bd_flip(s.bd_row, i);
          m_mem[s.bd_row][i] = ~m_mem[s.bd_row][i];
        end
      end
      for (int k = 0; k < 5; k++) if (m_fill_valid[k] && m_fill_row[k] == s.bd_row) count("backdoor flip of a held row");
    end
    req        = s.req;
    op         = s.op;
    lane       = s.lane;
    agent      = s.agent;
    row        = s.row;
    freg       = s.freg;
    wsel       = s.wsel;
    wo_data    = s.wo_data;
    wo_mask    = s.wo_mask;
    wo_freg    = s.wo_freg;
    wo_func    = s.wo_func;
    // The selected source offers the row, operation and register of the
    // grant, as the crossbar does. The other offers take bits of their data,
    // and about half of them the granted row, so that an offer at a held row
    // that is not selected is seen too.
    for (int i = 0; i < 5; i++) begin
      if (s.wsel[i]) begin
        wo_row[i*12+:12] = s.row;
        wo_op[i*3+:3]    = s.op;
        wo_rel[i*3+:3]   = s.freg;
      end else begin
        wo_row[i*12+:12] = s.wo_data[i*32+31] ? s.row : s.wo_data[i*32+:12];
        wo_op[i*3+:3]    = s.wo_data[i*32+12+:3];
        wo_rel[i*3+:3]   = s.wo_data[i*32+16+:3];
      end
    end
    inj        = s.inj;
    inj_flip   = s.inj_flip;
    inj_double = s.inj_double;
    hold       = s.hold;
    frel       = s.frel;
    scrub_req  = s.scrub_req;
    scrub_row  = s.scrub_row;
    init_valid = s.init_valid;
    init_row   = s.init_row;
  endtask

  // Drives one cycle at the falling edge and steps the model at the rising edge.
  task automatic run_one(input stim_t s);
    @(negedge clk);
    if (written_row >= 0) begin
      if (dut.u_ram.bd_read(written_row) !== m_mem[written_row])
        fail($sformatf("macro row %h holds %h, expected %h", written_row, dut.u_ram.bd_read(written_row),
                       m_mem[written_row]));
      written_row = -1;
    end
    drive(s);
    @(posedge clk);
    model_step(s);
    if (s.req && s.op == OP_FILL) begin
      lane_fill_at[s.freg]  = stim_index;
      lane_fill_row[s.freg] = s.row;
    end
    if (s.req && (s.op == OP_MERGE || s.op == OP_AMO)) lane_fill_at[s.freg] = -1;
    for (int k = 0; k < 5; k++) if (s.frel[k]) lane_fill_at[k] = -1;
    stim_index++;
  endtask

  task automatic run_cycles(input int n);
    for (int i = 0; i < n; i++) begin
      if (plan.size() != 0) run_one(plan.pop_front());
      else run_one(random_stim());
    end
  endtask

  task automatic run_plan();
    while (plan.size() != 0) run_one(plan.pop_front());
  endtask

  task automatic reset_bank();
    @(negedge clk);
    drive(idle());
    rst_ni = 1'b0;
    for (int k = 0; k < 5; k++) if (m_fill_valid[k]) count("reset with a fill held");
    model_reset();
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_ni     = 1'b1;
    last_rdata = rdata;
    last_rue   = rue;
  endtask

  task automatic compare_memory(input string when);
    int bad;
    bad = 0;
    #1;
    for (int r = 0; r < ROWS; r++) begin
      if (dut.u_ram.bd_read(r) !== m_mem[r]) begin
        bad++;
        if (bad <= 4) fail($sformatf("%s: macro row %h holds %h, expected %h", when, r, dut.u_ram.bd_read(r), m_mem[r]));
      end
    end
  endtask

  // ---------------------------------------------------------------- directed sequences
  function automatic void plan_idle(input int n);
    repeat (n) plan.push_back(idle());
  endfunction

  function automatic stim_t flipped(input stim_t s, input int r, input int bits);
    s.bd_row  = r;
    s.bd_flip = flip_bits(bits);
    return s;
  endfunction

  // Sets the byte mask of the granted source.
  function automatic stim_t with_mask(input stim_t s, input logic [3:0] mask);
    for (int i = 0; i < 5; i++) begin
      if (s.wsel[i]) begin
        s.wo_mask[i*4+:4] = mask;
        s.wo_freg[i*3+:3] = s.freg;
      end
    end
    return s;
  endfunction

  // Moves the offer of a hart's head source to its second source.
  function automatic stim_t to_second(input stim_t s);
    int h;
    h = s.lane;
    if (h < 2 && s.wsel[2*h]) begin
      s.wo_data[(2*h+1)*32+:32] = s.wo_data[2*h*32+:32];
      s.wo_mask[(2*h+1)*4+:4]   = s.wo_mask[2*h*4+:4];
      s.wo_freg[(2*h+1)*3+:3]   = s.wo_freg[2*h*3+:3];
      s.wsel                    = 5'(1 << (2 * h + 1));
    end
    return s;
  endfunction

  function automatic void plan_directed();
    int r;
    int other;
    int saved_hold;
    saved_hold = p_hold;
    p_hold     = 0;
    r     = $urandom_range(ROWS - 1);
    other = (r + 1) % ROWS;
    plan.push_back(access(OP_WRITE, 4, other));

    // a clean word put in by the backdoor, read back and merged over
    begin
      stim_t s;
      s         = access(OP_FILL, 4, r);
      s.bd_row  = r;
      s.bd_put  = 1'b1;
      s.bd_word = crw_ecc_ref_encode($urandom);
      plan.push_back(s);
      plan.push_back(access(OP_READ, 0, r));
      plan.push_back(access(OP_MERGE, 4, r));
    end

    // writes of other agents in the fill's loading cycle and before its write
    plan.push_back(access(OP_WRITE, 3, r));
    plan.push_back(access(OP_FILL, 0, r));
    plan.push_back(access(OP_WRITE, 4, r));
    plan.push_back(access(OP_MERGE, 0, r));
    plan.push_back(access(OP_READ, 3, r));
    plan.push_back(access(OP_FILL, 3, r));
    plan.push_back(access(OP_READ, 0, other));
    plan.push_back(access(OP_WRITE, 0, r));
    plan.push_back(access(OP_AMO, 3, r));
    plan.push_back(access(OP_READ, 4, r));
    plan_idle(2);

    // poison, then a whole-word write that replaces it
    begin
      stim_t s;
      plan.push_back(flipped(access(OP_FILL, 4, r), r, 2));
      plan.push_back(idle());
      s       = access(OP_MERGE, 4, r);
      s       = with_mask(s, 4'b0110);
      plan.push_back(s);
      plan.push_back(access(OP_READ, 0, r));
      plan.push_back(access(OP_WRITE, 0, r));
      plan.push_back(access(OP_READ, 3, r));
      plan_idle(2);

      // a merge whose mask has become whole writes a clean word
      plan.push_back(flipped(access(OP_FILL, 0, r), r, 2));
      plan.push_back(idle());
      s       = access(OP_MERGE, 0, r);
      s       = with_mask(s, 4'hf);
      plan.push_back(s);
      plan.push_back(access(OP_READ, 4, r));
      plan_idle(2);
    end

    // AMO over an uncorrectable word
    plan.push_back(flipped(access(OP_FILL, 3, r), r, 2));
    plan.push_back(access(OP_READ, 0, other));
    plan.push_back(access(OP_AMO, 3, r));
    plan.push_back(access(OP_READ, 0, r));
    plan.push_back(access(OP_WRITE, 4, r));
    plan_idle(2);

    // write-back loaded and written in an idle cycle
    plan.push_back(flipped(access(OP_READ, 0, r), r, 1));
    plan_idle(3);
    plan.push_back(access(OP_READ, 3, r));

    // write-back cancelled by a write in its loading cycle
    plan.push_back(flipped(access(OP_READ, 0, r), r, 1));
    plan.push_back(access(OP_WRITE, 3, r));
    plan_idle(3);

    // write-back emptied by a write after loading
    plan.push_back(flipped(access(OP_READ, 0, r), r, 1));
    plan.push_back(access(OP_READ, 0, other));
    plan.push_back(access(OP_WRITE, 4, r));
    plan_idle(3);

    // injection of one and two bits on each kind of write
    for (int bits = 1; bits <= 2; bits++) begin
      plan.push_back(with_inj(access(OP_WRITE, 0, r), bits));
      plan.push_back(access(OP_READ, 3, r));
      plan.push_back(access(OP_FILL, 3, other));
      plan.push_back(access(OP_WRITE, 4, other));
      plan.push_back(with_inj(access(OP_MERGE, 3, other), bits));
      plan.push_back(access(OP_READ, 0, other));
      plan.push_back(access(OP_WRITE, 3, r));
      plan.push_back(access(OP_FILL, 0, r));
      plan.push_back(idle());
      plan.push_back(with_inj(access(OP_AMO, 0, r), bits));
      plan.push_back(access(OP_READ, 4, r));
      plan_idle(3);
    end

    // fill and write-back held across an initialization
    plan.push_back(access(OP_WRITE, 3, r));
    plan.push_back(access(OP_FILL, 0, r));
    plan.push_back(flipped(access(OP_READ, 4, other), other, 1));
    plan.push_back(access(OP_READ, 3, other));
    for (int i = -2; i <= 2; i++) begin
      stim_t s;
      s            = idle();
      s.init_valid = 1'b1;
      s.init_row   = (r + i + ROWS) % ROWS;
      plan.push_back(s);
    end
    plan.push_back(access(OP_MERGE, 0, r));
    plan.push_back(access(OP_READ, 0, r));
    plan_idle(3);

    // scrub reads wait for a cycle without a grant or a write-back
    for (int i = 0; i < 8; i++) begin
      stim_t s;
      s           = (i < 3) ? access(OP_READ, (i % 3) * 2, r) : idle();
      s.scrub_req = 1'b1;
      s.scrub_row = other;
      if (i == 0) s = flipped(s, other, 1);
      plan.push_back(s);
    end

    // both registers of a hart held at once, merged by the second source
    // and by the head, with writes to both rows in between
    begin
      stim_t s;
      plan.push_back(access(OP_FILL, 2, r));
      plan.push_back(access(OP_FILL, 3, other));
      plan.push_back(access(OP_WRITE, 0, r));
      plan.push_back(access(OP_WRITE, 4, other));
      s      = access(OP_MERGE, 3, other);
      s      = with_mask(to_second(s), 4'b0001);
      plan.push_back(s);
      s      = access(OP_MERGE, 2, r);
      s      = with_mask(from_head(s), 4'b1000);
      plan.push_back(s);
      plan.push_back(access(OP_READ, 0, r));
      plan.push_back(access(OP_READ, 4, other));
      plan_idle(2);
    end

    // a second-source merge over a poisoned fill, then an AMO from register 1
    begin
      stim_t s;
      plan.push_back(flipped(access(OP_FILL, 1, r), r, 2));
      plan.push_back(access(OP_FILL, 0, other));
      s = access(OP_MERGE, 1, r);
      s = with_mask(to_second(s), 4'b0010);
      plan.push_back(s);
      plan.push_back(access(OP_AMO, 0, other));
      plan.push_back(access(OP_READ, 3, r));
      plan_idle(2);
    end

    // a fill released in its loading cycle, with a write to its row then,
    // and its register filled again in the next cycle
    begin
      stim_t s;
      plan.push_back(access(OP_FILL, 0, r));
      s         = access(OP_WRITE, 4, r);
      s.frel[0] = 1'b1;
      plan.push_back(s);
      plan.push_back(access(OP_FILL, 0, other));
      plan.push_back(access(OP_WRITE, 3, other));
      plan.push_back(access(OP_MERGE, 0, other));
      plan.push_back(access(OP_READ, 4, other));

      // a loaded fill that holds a UE released, then its row filled again
      plan.push_back(flipped(access(OP_FILL, 3, r), r, 2));
      plan.push_back(idle());
      s         = idle();
      s.frel[3] = 1'b1;
      plan.push_back(s);
      plan.push_back(access(OP_FILL, 3, r));
      plan.push_back(idle());
      plan.push_back(access(OP_AMO, 3, r));
      plan.push_back(access(OP_READ, 0, r));
      plan.push_back(access(OP_WRITE, 0, r));
      plan_idle(2);
    end

    // a write-back and a scrub read held back while a second entry is offered
    begin
      stim_t s;
      plan.push_back(flipped(access(OP_READ, 0, r), r, 1));
      plan.push_back(idle());
      s      = idle();
      s.hold = 1'b1;
      plan.push_back(s);
      plan.push_back(s);
      plan.push_back(idle());
      s           = idle();
      s.hold      = 1'b1;
      s.scrub_req = 1'b1;
      s.scrub_row = other;
      plan.push_back(s);
      s.hold = 1'b0;
      plan.push_back(s);
      plan_idle(2);
    end
    p_hold = saved_hold;
  endfunction

  // Completes every held fill, so that a directed sequence starts with free lanes.
  task automatic finish_fills();
    for (int k = 0; k < 5; k++) begin
      if (lane_fill_at[k] >= 0) begin
        while (stim_index < lane_fill_at[k] + 2) run_one(idle());
        run_one(access(OP_MERGE, k, lane_fill_row[k]));
      end
    end
  endtask

  // Makes sure that a reset meets a loaded fill register.
  task automatic hold_fill();
    for (int k = 0; k < 5; k++) begin
      if (lane_fill_at[k] < 0) begin
        run_one(access(OP_FILL, k, pick_row()));
        run_one(idle());
        return;
      end
    end
  endtask

  task automatic full_init();
    for (int r = 0; r < ROWS; r++) begin
      stim_t s;
      s            = idle();
      s.init_valid = 1'b1;
      s.init_row   = r;
      run_one(s);
    end
    for (int r = 0; r < ROWS; r++) begin
      if (m_mem[r] !== 39'd0) fail($sformatf("model row %h not zero after initialization", r));
    end
    compare_memory("after initialization");
  endtask

  // ---------------------------------------------------------------- main
  task automatic need(input string name);
    if (!events.exists(name)) fail($sformatf("case never exercised: %s", name));
  endtask

  initial begin
    int phases;
    if (!$value$plusargs("phases=%d", phases)) phases = 24;
    if (!$value$plusargs("max_print=%d", max_print)) max_print = 50;
    written_row = -1;
    stim_index  = 0;
    rst_ni      = 1'b0;
    drive(idle());
    model_reset();

    test_code(40);

    // the model starts from the power-up contents of the macro
    for (int r = 0; r < ROWS; r++) m_mem[r] = dut.u_ram.bd_read(r);
    reset_bank();

    for (int ph = 0; ph < phases; ph++) begin
      draw_knobs();
      if (ph % 4 == 0) begin
        finish_fills();
        plan_directed();
      end
      run_cycles(1500);
      if (ph == 2) full_init();
      if (ph % 6 == 5) begin
        draw_knobs();
        p_req = 95;
        run_cycles($urandom_range(40, 5));
        hold_fill();
        reset_bank();
      end
    end
    run_cycles(4);
    compare_memory("at the end");

    foreach (events[s]) $display("crw_bank_tb: %s: %0d", s, events[s]);
    need("code: single flip");
    need("code: double flip");
    need("CE read");
    need("UE read");
    need("MERGE");
    need("MERGE poisoned");
    need("MERGE whole over UE");
    need("AMO");
    need("AMO over UE");
    need("write in the loading cycle of a fill");
    need("write over a held fill");
    need("initialization over a fill");
    need("write-back loaded");
    need("write-back written");
    need("write-back cancelled in its loading cycle");
    need("write-back emptied by a write");
    need("scrub read");
    need("init write");
    need("injection of 1 bits");
    need("injection of 2 bits");
    need("reset with a fill held");
    need("backdoor flip of a held row");
    need("backdoor write");
    need("two fills held by one hart");
    need("MERGE from source 1");
    need("MERGE from source 3");
    need("MERGE from source 4");
    need("WRITE from source 1");
    need("WRITE from source 3");
    need("hold over a write-back");
    need("hold over a scrub read");
    need("release of a fill in flight");
    need("release of a loaded fill");
    need("release of a free register");
    need("FILL in the cycle after a release");
    for (int fn = 0; fn <= 8; fn++) need($sformatf("AMO function %0d", fn));
    if (errors == 0) begin
      $display("crw_bank_tb: PASS");
      $finish;
    end else begin
      $display("crw_bank_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end
  end

  // cycle watchdog
  always @(posedge clk)
    if (cycle == 500_000) begin
      fail("watchdog: 500000 cycles");
      $display("crw_bank_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end

endmodule
