// ============================================================================
// crw_mpu_formal.sv : Proof harness for the PMP decision and locks
// ============================================================================

module crw_mpu_formal (
    input logic        clk,
    input logic        csr_req_valid,
    input logic        csr_req_write,
    input logic [11:0] csr_req_addr,
    input logic [31:0] csr_req_wdata,
    input logic        chk_valid_bk,
    input logic        chk_priv_bk,
    input logic        chk_read_bk,
    input logic        chk_write_bk,
    input logic        chk_two_bk,
    input logic [31:0] chk_addr_bk
);

  `include "crw_mpu_ref.svh"

  // ---------------------------------------------------------------- reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_ni = started;

  // ---------------------------------------------------------------- design
  logic       csr_rsp_valid;
  logic [31:0] csr_rsp_rdata;
  logic       csr_rsp_error;
  logic       chk_deny_bk;
  logic [1:0] chk_deny_word_bk;

  crw_mpu dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .csr_req_valid   (csr_req_valid),
      .csr_req_write   (csr_req_write),
      .csr_req_addr    (csr_req_addr),
      .csr_req_wdata   (csr_req_wdata),
      .csr_rsp_valid   (csr_rsp_valid),
      .csr_rsp_rdata   (csr_rsp_rdata),
      .csr_rsp_error   (csr_rsp_error),
      .chk_valid_bk    (chk_valid_bk),
      .chk_priv_bk     (chk_priv_bk),
      .chk_read_bk     (chk_read_bk),
      .chk_write_bk    (chk_write_bk),
      .chk_two_bk      (chk_two_bk),
      .chk_addr_bk     (chk_addr_bk),
      .chk_deny_bk     (chk_deny_bk),
      .chk_deny_word_bk(chk_deny_word_bk)
  );

  // ---------------------------------------------------------------- registers one cycle back
  // A check sees the registers as they stood in the cycle before, because
  // its request was accepted then.
  logic [255:0]  past_cfg;
  logic [1023:0] past_pmpaddr;
  logic [2:0]    past_mseccfg;
  logic          past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_cfg     <= dut.cfg_q;
    past_pmpaddr <= dut.pmpaddr_q;
    past_mseccfg <= dut.mseccfg_q;
    past_valid   <= started;
  end

`ifdef CRW_FORMAL_LOCK
  // ==========================================================================
  // Locks and sticky bits
  // ==========================================================================

  always_comb begin
    if (past_valid && rst_ni) begin
      a_mml_sticky:  assert (!past_mseccfg[0] || dut.mseccfg_q[0]);
      a_mmwp_sticky: assert (!past_mseccfg[1] || dut.mseccfg_q[1]);
    end
  end

  for (genvar e = 0; e < 32; e++) begin : g_lock
    wire locked = past_valid && rst_ni && past_cfg[e*8+7] && !past_mseccfg[2];

    always_comb begin
      if (locked) begin
        a_cfg_locked:  assert (dut.cfg_q[e*8+:8] == past_cfg[e*8+:8]);
        a_addr_locked: assert (dut.pmpaddr_q[e*32+:32] == past_pmpaddr[e*32+:32]);
      end
    end

    if (e < 31) begin : g_tor
      wire tor_locked = past_valid && rst_ni && past_cfg[(e+1)*8+7]
                        && past_cfg[(e+1)*8+3+:2] == 2'd1 && !past_mseccfg[2];

      always_comb begin
        if (tor_locked) begin
          a_tor_below_locked: assert (dut.pmpaddr_q[e*32+:32] == past_pmpaddr[e*32+:32]);
        end
      end
    end
  end

`else
  // ==========================================================================
  // Decision of each word
  // ==========================================================================

  // Region bounds of one entry as the rule registers hold them: the word
  // below the region and its last word, clipped to the TCM window, with -1
  // for none. Result {below, last}.
  function automatic logic [31:0] expected_bounds(input logic [255:0]  cfg,
                                                  input logic [1023:0] pmpaddr,
                                                  input int            i);
    logic [33:0] here;
    logic [33:0] below;
    logic [33:0] span;
    logic [33:0] base;
    logic [33:0] top;
    here  = {2'b00, pmpaddr[i*32+:32]};
    below = (i == 0) ? 34'd0 : {2'b00, pmpaddr[(i-1)*32+:32]};
    span  = {2'b00, pmpaddr[i*32+:32] ^ (pmpaddr[i*32+:32] + 32'd1)};
    case (cfg[i*8+3+:2])
      2'd1: begin
        base = below;
        top  = here;
      end
      2'd2: begin
        base = here;
        top  = here + 34'd1;
      end
      2'd3: begin
        base = here & ~span;
        top  = (here | span) + 34'd1;
      end
      default: begin
        base = 34'h8000;
        top  = 34'd0;
      end
    endcase
    if (base > 34'h8000) base = 34'h8000;
    if (top > 34'h8000) top = 34'h8000;
    base = base - 34'd1;
    top  = top - 34'd1;
    expected_bounds = {base[15:0], top[15:0]};
  endfunction

  // The region bounds always follow the registers of the cycle before, and
  // the permissions follow the registers whenever no reload is pending. These
  // are the invariants that make the decision inductive.
  for (genvar e = 0; e < 32; e++) begin : g_rules
    wire [31:0] bounds = {dut.u_rules.rule_below[e*16+:16], dut.u_rules.rule_last[e*16+:16]};

    always_comb begin
      if (past_valid && rst_ni) begin
        a_bounds_current: assert (bounds == expected_bounds(past_cfg, past_pmpaddr, e));
      end
    end
  end

  always_comb begin
    if (rst_ni && !dut.u_rules.load_q) begin
      a_rules_current: assert (dut.u_rules.rule_perm == dut.u_rules.perm_d &&
                               dut.u_rules.m_default == !dut.mseccfg_q[1]);
    end
  end

  logic [1:0] expected_deny;

  always_comb begin
    expected_deny = ref_deny(past_cfg, past_pmpaddr, past_mseccfg, chk_valid_bk, chk_priv_bk,
                             chk_read_bk, chk_write_bk, chk_two_bk, chk_addr_bk);
    if (past_valid && rst_ni) begin
`ifdef CRW_FORMAL_WORD1
      a_word1: assert (chk_deny_word_bk[1] == expected_deny[1]);
`else
      a_word0: assert (chk_deny_word_bk[0] == expected_deny[0]);
`endif
    end
  end
`endif

endmodule
