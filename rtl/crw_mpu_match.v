// ============================================================================
// crw_mpu_match.v : BK-stage region match and permission pick
// ============================================================================

module crw_mpu_match (
    rule_below,
    rule_last,
    rule_perm,
    m_default,
    chk_valid_bk,
    chk_priv_bk,
    chk_read_bk,
    chk_write_bk,
    chk_two_bk,
    chk_addr_bk,
    chk_deny_bk,
    chk_deny_word_bk
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  // ---------------------------------------------------------------- local constants
  localparam integer NUM_ENTRIES = CRW_PMP_ENTRIES;
  localparam integer HALF = NUM_ENTRIES / 2;
  localparam integer WORD_AW = CRW_TCM_AW - 2;
  localparam integer BOUND_W = WORD_AW + 1;
  localparam integer PERM_W = 4;
  localparam integer PERM_M_R = 0;
  localparam integer PERM_M_W = 1;
  localparam integer PERM_U_R = 2;
  localparam integer PERM_U_W = 3;

  // verilog_format: off
  input  wire [NUM_ENTRIES*BOUND_W-1:0] rule_below;
  input  wire [NUM_ENTRIES*BOUND_W-1:0] rule_last;
  input  wire [NUM_ENTRIES*PERM_W-1:0]  rule_perm;
  input  wire                           m_default;

  input  wire                           chk_valid_bk;
  input  wire                           chk_priv_bk;
  input  wire                           chk_read_bk;
  input  wire                           chk_write_bk;
  input  wire                           chk_two_bk;
  // The byte offset is never checked because the grain is one word.
  // verilator lint_off UNUSEDSIGNAL
  input  wire [CRW_XLEN-1:0]            chk_addr_bk;
  // verilator lint_on UNUSEDSIGNAL
  output wire                           chk_deny_bk;
  output wire [CRW_DW_WORDS-1:0]        chk_deny_word_bk;
  // verilog_format: on

  genvar e;
  genvar w;

  // ---------------------------------------------------------------- word addresses
  // The second word is never formed. Its carry out of the window is the
  // all-ones first word, and its compares move by one against the bounds.
  wire signed [     BOUND_W-1:0] word_addr;
  wire        [CRW_DW_WORDS-1:0] word_inside;
  wire        [CRW_DW_WORDS-1:0] word_used;

  assign word_addr      = {1'b0, chk_addr_bk[CRW_TCM_AW-1:2]};
  assign word_inside[0] = (chk_addr_bk[CRW_XLEN-1:CRW_TCM_AW] == {(CRW_XLEN - CRW_TCM_AW) {1'b0}});
  assign word_inside[1] = word_inside[0] && !(&chk_addr_bk[CRW_TCM_AW-1:2]);
  assign word_used      = {chk_valid_bk && chk_two_bk, chk_valid_bk};

  // ---------------------------------------------------------------- region match
  // First word: below < a <= last. Second word: below <= a < last.
  wire [NUM_ENTRIES-1:0] match[0:CRW_DW_WORDS-1];

  generate
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin : g_match
      wire signed [BOUND_W-1:0] below = rule_below[e*BOUND_W+:BOUND_W];
      wire signed [BOUND_W-1:0] last = rule_last[e*BOUND_W+:BOUND_W];

      assign match[0][e] = (word_addr > below) && (word_addr <= last);
      assign match[1][e] = (word_addr >= below) && (word_addr < last);
    end
  endgenerate

  // ---------------------------------------------------------------- entry permission
  // The permission of every entry for this access is formed beside the
  // compare, so the trees carry a single bit.
  wire [NUM_ENTRIES-1:0] entry_allows;

  generate
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin : g_allow
      wire [PERM_W-1:0] perm = rule_perm[e*PERM_W+:PERM_W];
      wire can_read  = (chk_priv_bk == CRW_PRIV_M) ? perm[PERM_M_R] : perm[PERM_U_R];
      wire can_write = (chk_priv_bk == CRW_PRIV_M) ? perm[PERM_M_W] : perm[PERM_U_W];
      assign entry_allows[e] = (can_read || !chk_read_bk) && (can_write || !chk_write_bk);
    end
  endgenerate

  // ---------------------------------------------------------------- match and pick
  // Each word takes the lowest matching entry from two trees of HALF entries
  // and a final select, to keep the BK path into the store buffer short.
  wire                    no_match_allowed;
  wire [CRW_DW_WORDS-1:0] deny_word;

  assign no_match_allowed = (chk_priv_bk == CRW_PRIV_M) && m_default;

  generate
    for (w = 0; w < CRW_DW_WORDS; w = w + 1) begin : g_word
      wire                   low_hit;
      wire                   low_allows;
      wire                   high_hit;
      wire                   high_allows;
      wire                   allowed;

      crw_mpu_pick #(
          .WIDTH(HALF)
      ) u_pick_low (
          .hit    (match[w][HALF-1:0]),
          .value  (entry_allows[HALF-1:0]),
          .any_hit(low_hit),
          .picked (low_allows)
      );

      crw_mpu_pick #(
          .WIDTH(HALF)
      ) u_pick_high (
          .hit    (match[w][NUM_ENTRIES-1:HALF]),
          .value  (entry_allows[NUM_ENTRIES-1:HALF]),
          .any_hit(high_hit),
          .picked (high_allows)
      );

      assign allowed = low_hit  ? low_allows :
                       high_hit ? high_allows : no_match_allowed;

      assign deny_word[w] = word_used[w] && !(word_inside[w] && allowed);
    end
  endgenerate

  assign chk_deny_word_bk = deny_word;
  assign chk_deny_bk      = |deny_word;

endmodule
