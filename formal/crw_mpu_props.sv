// ============================================================================
// crw_mpu_props.sv : Proved PMP decision and lock properties for simulation
// ============================================================================

module crw_mpu_props (
    input logic          clk,
    input logic          rst_ni,
    input logic [255:0]  cfg_q,
    input logic [1023:0] pmpaddr_q,
    input logic [2:0]    mseccfg_q,
    input logic          chk_valid_bk,
    input logic          chk_priv_bk,
    input logic          chk_read_bk,
    input logic          chk_write_bk,
    input logic          chk_two_bk,
    input logic [31:0]   chk_addr_bk,
    input logic [1:0]    chk_deny_word_bk
);

  `include "crw_chk_reset.svh"
  `include "crw_mpu_ref.svh"

  default clocking cb @(posedge clk);
  endclocking

  /* verilator lint_off SYNCASYNCNET */
  // The synchronized reset is unknown until the clock has run, so only a
  // released reset enables the assertions.
  default disable iff (rst_ni !== 1'b1 || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------- reference decision
  // A check is decided by the registers of the cycle before, in which its
  // request was accepted.
  logic [255:0]  past_cfg;
  logic [1023:0] past_pmpaddr;
  logic [2:0]    past_mseccfg;
  logic [1:0]    expected_deny;

  always_ff @(posedge clk) begin
    past_cfg     <= cfg_q;
    past_pmpaddr <= pmpaddr_q;
    past_mseccfg <= mseccfg_q;
  end

  always_comb begin
    expected_deny = ref_deny(past_cfg, past_pmpaddr, past_mseccfg, chk_valid_bk, chk_priv_bk,
                             chk_read_bk, chk_write_bk, chk_two_bk, chk_addr_bk);
  end

  p_word0: assert property (chk_deny_word_bk[0] == expected_deny[0]);
  p_word1: assert property (chk_deny_word_bk[1] == expected_deny[1]);

  // ---------------------------------------------------------------- locks and sticky bits
  p_mml_sticky:  assert property (mseccfg_q[0] |=> mseccfg_q[0]);
  p_mmwp_sticky: assert property (mseccfg_q[1] |=> mseccfg_q[1]);

  for (genvar e = 0; e < 32; e++) begin : g_lock
    p_cfg_locked:  assert property (cfg_q[e*8+7] && !mseccfg_q[2] |=> $stable(cfg_q[e*8+:8]));
    p_addr_locked: assert property (cfg_q[e*8+7] && !mseccfg_q[2]
                                    |=> $stable(pmpaddr_q[e*32+:32]));
    if (e < 31) begin : g_tor
      p_tor_below_locked: assert property (
          cfg_q[(e+1)*8+7] && cfg_q[(e+1)*8+3+:2] == 2'd1 && !mseccfg_q[2]
          |=> $stable(pmpaddr_q[e*32+:32]));
    end
  end

endmodule

bind crw_mpu crw_mpu_props u_mpu_props (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .cfg_q           (cfg_q),
    .pmpaddr_q       (pmpaddr_q),
    .mseccfg_q       (mseccfg_q),
    .chk_valid_bk    (chk_valid_bk),
    .chk_priv_bk     (chk_priv_bk),
    .chk_read_bk     (chk_read_bk),
    .chk_write_bk    (chk_write_bk),
    .chk_two_bk      (chk_two_bk),
    .chk_addr_bk     (chk_addr_bk),
    .chk_deny_word_bk(chk_deny_word_bk)
);
