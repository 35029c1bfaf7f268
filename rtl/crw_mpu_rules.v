// ============================================================================
// crw_mpu_rules.v : PMP region bounds and permissions per entry
// ============================================================================

module crw_mpu_rules (
    clk,
    rst_ni,
    reload,
    group,
    cfg,
    pmpaddr,
    mseccfg,
    rule_below,
    rule_last,
    rule_perm,
    m_default
);

  `include "crw_geometry.vh"
  `include "crw_csr.vh"

  // ---------------------------------------------------------------- local constants
  localparam integer NUM_ENTRIES = CRW_PMP_ENTRIES;
  localparam integer CFG_W = 8;
  localparam integer SEC_W = CRW_MSECCFG_W;
  localparam integer GROUP_SIZE = 4;
  localparam integer NUM_GROUPS = NUM_ENTRIES / GROUP_SIZE;
  localparam integer GROUP_W = 3;

  // Each region is kept as the word below it and its last word, both clipped
  // to the TCM window and signed, with -1 for a region that starts at word 0
  // or an empty one. Every word at or above the window top is denied anyway,
  // so a 16-bit compare gives the same answer as the full 34-bit one for every
  // word that matters. Both words of an access then compare the BK address
  // itself, without an increment for the second word.
  localparam integer WORD_AW = CRW_TCM_AW - 2;
  localparam integer BOUND_W = WORD_AW + 1;
  localparam integer WIDE_W = CRW_XLEN + 2;
  localparam [BOUND_W-1:0] WINDOW_LAST = {1'b0, {WORD_AW{1'b1}}};
  localparam [BOUND_W-1:0] NONE = {BOUND_W{1'b1}};
  localparam [WIDE_W-1:0] WIDE_WINDOW_LAST = {{(WIDE_W - BOUND_W) {1'b0}}, WINDOW_LAST};
  localparam [WIDE_W-1:0] WIDE_NONE = {WIDE_W{1'b1}};

  // permission bits of an entry
  localparam integer PERM_W = 4;
  localparam integer PERM_M_R = 0;
  localparam integer PERM_M_W = 1;
  localparam integer PERM_U_R = 2;
  localparam integer PERM_U_W = 3;

  // verilog_format: off
  input  wire                            clk;
  input  wire                            rst_ni;
  input  wire                            reload;
  input  wire [GROUP_W-1:0]              group;
  input  wire [NUM_ENTRIES*CFG_W-1:0]    cfg;
  input  wire [NUM_ENTRIES*CRW_XLEN-1:0] pmpaddr;
  input  wire [SEC_W-1:0]                mseccfg;
  output reg  [NUM_ENTRIES*BOUND_W-1:0]  rule_below;
  output reg  [NUM_ENTRIES*BOUND_W-1:0]  rule_last;
  output reg  [NUM_ENTRIES*PERM_W-1:0]   rule_perm;
  output reg                             m_default;
  // verilog_format: on

  genvar e;

  // ---------------------------------------------------------------- window clip
  // The only negative word is -1.
  function automatic [BOUND_W-1:0] clip;
    input [WIDE_W-1:0] word;
    begin
      if (word[WIDE_W-1]) begin
        clip = NONE;
      end else if (word >= WIDE_WINDOW_LAST) begin
        clip = WINDOW_LAST;
      end else begin
        clip = word[BOUND_W-1:0];
      end
    end
  endfunction

  wire mml = mseccfg[CRW_MSECCFG_MML];

  // ================================================================ region bounds
  // A CSR write changes the bounds of the four entries of its group at most,
  // and through a TOR base the first entry of the next group. The bounds of
  // that group are computed by four shared units in the cycle after the
  // write, from the stored registers.
  reg               load_q;
  reg [GROUP_W-1:0] group_q;

  // ---------------------------------------------------------------- group inputs
  // Word k of the padded list is pmpaddr k-1, and word 0 is the zero below
  // entry 0.
  wire [(NUM_ENTRIES+1)*CRW_XLEN-1:0] padded_addr = {pmpaddr, {CRW_XLEN{1'b0}}};
  wire [CRW_XLEN-1:0]                 slot_addr   [0:GROUP_SIZE];

  generate
    for (e = 0; e <= GROUP_SIZE; e = e + 1) begin : g_slot_addr
      assign slot_addr[e] = padded_addr[(group_q*GROUP_SIZE+e)*CRW_XLEN+:CRW_XLEN];
    end
  endgenerate

  // ---------------------------------------------------------------- bound units
  wire [GROUP_SIZE*BOUND_W-1:0] slot_below;
  wire [GROUP_SIZE*BOUND_W-1:0] slot_last;
  wire [           BOUND_W-1:0] carry_below;

  generate
    for (e = 0; e < GROUP_SIZE; e = e + 1) begin : g_unit
      localparam integer MODE_LO = CRW_PMPCFG_A_LO;

      wire [CRW_PMP_MODE_W-1:0] mode = cfg[(group_q*GROUP_SIZE+e)*CFG_W+MODE_LO+:CRW_PMP_MODE_W];
      wire [      CRW_XLEN-1:0] entry_addr = slot_addr[e+1];
      wire [      CRW_XLEN-1:0] below = slot_addr[e];
      wire [      CRW_XLEN-1:0] napot_span;
      reg  [        WIDE_W-1:0] below_word;
      reg  [        WIDE_W-1:0] last_word;

      assign napot_span = entry_addr ^ (entry_addr + 1'b1);

      always @(*) begin
        case (mode)
          CRW_PMP_TOR: begin
            below_word = {2'b00, below} - 1'b1;
            last_word  = {2'b00, entry_addr} - 1'b1;
          end
          CRW_PMP_NA4: begin
            below_word = {2'b00, entry_addr} - 1'b1;
            last_word  = {2'b00, entry_addr};
          end
          CRW_PMP_NAPOT: begin
            below_word = {2'b00, entry_addr & ~napot_span} - 1'b1;
            last_word  = {2'b00, entry_addr | napot_span};
          end
          // an OFF entry gets an empty range
          default: begin
            below_word = WIDE_WINDOW_LAST;
            last_word  = WIDE_NONE;
          end
        endcase
      end

      assign slot_below[e*BOUND_W+:BOUND_W] = clip(below_word);
      assign slot_last[e*BOUND_W+:BOUND_W]  = clip(last_word);
    end
  endgenerate

  // TOR base of the first entry of the next group
  assign carry_below = clip({2'b00, slot_addr[GROUP_SIZE]} - 1'b1);

  // ================================================================ permissions
  wire [NUM_ENTRIES*PERM_W-1:0] perm_d;

  generate
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin : g_entry
      wire [CFG_W-1:0] entry_cfg = cfg[e*CFG_W+:CFG_W];

      // Without MML a clear L leaves M unchecked. Under MML, L selects an
      // M-mode or a U-mode rule, and R=0,W=1 and LRWX=1111 are shared.
      wire l = entry_cfg[CRW_PMPCFG_L];
      wire r = entry_cfg[CRW_PMPCFG_R];
      wire w = entry_cfg[CRW_PMPCFG_W];
      wire x = entry_cfg[CRW_PMPCFG_X];

      reg  [PERM_W-1:0] perm;

      always @(*) begin
        perm = {PERM_W{1'b0}};
        if (!mml) begin
          perm[PERM_M_R] = r || !l;
          perm[PERM_M_W] = w || !l;
          perm[PERM_U_R] = r;
          perm[PERM_U_W] = w;
        end else if (!r && w && !l) begin
          // shared data, U writes only with X
          perm[PERM_M_R] = 1'b1;
          perm[PERM_M_W] = 1'b1;
          perm[PERM_U_R] = 1'b1;
          perm[PERM_U_W] = x;
        end else if (!r && w) begin
          // shared code, M reads only with X
          perm[PERM_M_R] = x;
        end else if (l && r && w && x) begin
          // shared read-only data
          perm[PERM_M_R] = 1'b1;
          perm[PERM_U_R] = 1'b1;
        end else if (l) begin
          perm[PERM_M_R] = r;
          perm[PERM_M_W] = w;
        end else begin
          perm[PERM_U_R] = r;
          perm[PERM_U_W] = w;
        end
      end

      assign perm_d[e*PERM_W+:PERM_W] = perm;
    end
  endgenerate

  // ================================================================ rule flops
  // Rules are loaded one cycle after a CSR write, which keeps the CSR input
  // path off the bound adders. A request accepted in the cycle after the
  // write is checked in the cycle after that, so it already sees the new
  // rules. Permissions and the M default are loaded for every entry because
  // MML changes them all.
  wire [NUM_GROUPS-1:0] group_load = load_q ? ({{(NUM_GROUPS - 1) {1'b0}}, 1'b1} << group_q)
                                            : {NUM_GROUPS{1'b0}};

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q    <= 1'b0;
      group_q   <= {GROUP_W{1'b0}};
      m_default <= 1'b1;
      rule_perm <= {NUM_ENTRIES{2'b00, 2'b11}};
    end else begin
      load_q <= reload;
      if (reload) begin
        group_q <= group;
      end
      if (load_q) begin
        rule_perm <= perm_d;
        m_default <= !mseccfg[CRW_MSECCFG_MMWP];
      end
    end
  end

  generate
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin : g_rule
      localparam integer GROUP = e / GROUP_SIZE;
      localparam integer SLOT = e % GROUP_SIZE;

      wire carry_load;

      if (SLOT == 0 && GROUP > 0) begin : g_carry
        assign carry_load = group_load[GROUP-1]
            && (cfg[e*CFG_W+CRW_PMPCFG_A_LO+:CRW_PMP_MODE_W] == CRW_PMP_TOR);
      end else begin : g_no_carry
        assign carry_load = 1'b0;
      end

      always @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          rule_below[e*BOUND_W+:BOUND_W] <= WINDOW_LAST;
          rule_last[e*BOUND_W+:BOUND_W]  <= NONE;
        end else if (group_load[GROUP]) begin
          rule_below[e*BOUND_W+:BOUND_W] <= slot_below[SLOT*BOUND_W+:BOUND_W];
          rule_last[e*BOUND_W+:BOUND_W]  <= slot_last[SLOT*BOUND_W+:BOUND_W];
        end else if (carry_load) begin
          rule_below[e*BOUND_W+:BOUND_W] <= carry_below;
        end
      end
    end
  endgenerate

endmodule
