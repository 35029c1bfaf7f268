// ============================================================================
// crw_tb_pkg.sv : top-level testbench classes
// ============================================================================

`timescale 1ns / 1ps

package crw_tb_pkg;

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_axi.vh"
  `include "crw_csr.vh"
  `include "crw_ecc.vh"

  // ---------------------------------------------------------------- reset requests from tests
  class crw_reset_ctl;
    static bit assert_req;
    static int hold = 5;
    static bit late;
    static bit with_inputs;
  endclass

  `include "crw_tb_common.svh"
  `include "crw_pmp_model.svh"
  `include "crw_ecc_code.svh"
  `include "crw_ecc_model.svh"
  `include "crw_ref_model.svh"
  `include "crw_scoreboard.svh"
  `include "crw_hart_agent.svh"
  `include "crw_axi_master.svh"
  `include "crw_dma_agent.svh"
  `include "crw_env.svh"
  `include "crw_test_base.svh"
  `include "crw_tests_directed.svh"
  `include "crw_tests_ordering.svh"
  `include "crw_tests_random.svh"
  `include "crw_tests_model.svh"
  `include "crw_tests_corner.svh"
  `include "crw_tests_isa.svh"
  `include "crw_tests_axi.svh"
  `include "crw_tests_gaps.svh"
  `include "crw_tests_guard.svh"
  `include "crw_tests_progress.svh"
  `include "crw_tests_rules.svh"
  `include "crw_tests_ecc.svh"
  `include "crw_tests_closure.svh"
  `include "crw_tests_pair.svh"
  `include "crw_tests_gate.svh"
  `include "crw_tests_smepmp.svh"
  `include "crw_tests_window.svh"
  `include "crw_tests_reset.svh"

  // ---------------------------------------------------------------- test selection
  function automatic crw_test crw_make_test(string name, crw_env env);
    crw_test_random r;
    case (name)
      "widths_banks":       begin crw_test_widths_banks t = new(env);       return t; end
      "misaligned":         begin crw_test_misaligned t = new(env);         return t; end
      "load_to_use":        begin crw_test_load_to_use t = new(env);        return t; end
      "fwd_two_stores":     begin crw_test_fwd_two_stores t = new(env);     return t; end
      "dr1_drain":          begin crw_test_dr1_drain t = new(env);          return t; end
      "dr3_merge":          begin crw_test_dr3_merge t = new(env);          return t; end
      "dr4_mailbox":        begin crw_test_dr4_mailbox t = new(env, 0);     return t; end
      "dr4_mailbox_dma":    begin crw_test_dr4_mailbox t = new(env, 1);     return t; end
      "squash":             begin crw_test_squash t = new(env);             return t; end
      "pmp":                begin crw_test_pmp t = new(env);                return t; end
      "fence":              begin crw_test_fence t = new(env);              return t; end
      "amo_lw":             begin crw_test_amo_lw t = new(env);             return t; end
      "amo_lrsc_counter":   begin crw_test_amo_lrsc_counter t = new(env);   return t; end
      "lrsc_dma":           begin crw_test_lrsc_dma t = new(env);           return t; end
      "lr_same_cycle":      begin crw_test_lr_same_cycle t = new(env);      return t; end
      "lock_handoff":       begin crw_test_lock_handoff t = new(env);       return t; end
      "lrsc_steady":        begin crw_test_lrsc_steady t = new(env, 1, 0);  return t; end
      "lrsc_steady_dma":    begin crw_test_lrsc_steady t = new(env, 0, 1);  return t; end
      "lrsc_steady_both":   begin crw_test_lrsc_steady t = new(env, 1, 1);  return t; end
      "amo_contention":     begin crw_test_amo_contention t = new(env);     return t; end
      "full_stb":           begin crw_test_full_stb t = new(env);           return t; end
      "reset":              begin crw_test_reset t = new(env, 1);           return t; end
      "reset_late":         begin crw_test_reset t = new(env, 0);           return t; end
      "reset_with_inputs":  begin crw_test_reset t = new(env, 1, 1);        return t; end
      "rand_init":          begin crw_test_rand_init t = new(env);          return t; end
      "random_private":     begin r = new(env, 0);                          return r; end
      "random_shared":      begin r = new(env, 1);                          return r; end
      "latency":            begin crw_test_latency t = new(env, 0);         return t; end
      "latency_amo":        begin crw_test_latency t = new(env, 1);         return t; end
      "throughput":         begin crw_test_throughput t = new(env);         return t; end
      "fault_busy_bank":    begin crw_test_fault_busy_bank t = new(env);    return t; end
      "corr_split_load":    begin crw_test_corr_split_load t = new(env);    return t; end
      "model_litmus":       begin crw_test_model_litmus t = new(env);       return t; end
      "r2_fence_w":         begin crw_test_fence_w t = new(env);            return t; end
      "r2_dead_slot":       begin crw_test_dead_slot t = new(env, 0);       return t; end
      "r2_dead_slot_c2":    begin crw_test_dead_slot t = new(env, 1);       return t; end
      "r2_reset_write":     begin crw_test_reset_write t = new(env);        return t; end
      "reset_async_late":   begin crw_test_reset_async_late t = new(env);   return t; end
      "reset_with_request": begin crw_test_reset_with_request t = new(env); return t; end
      "r2_guard_steady":    begin crw_test_guard_steady t = new(env, 0);    return t; end
      "r2_guard_steady_dma": begin crw_test_guard_steady t = new(env, 1);   return t; end
      "r2_amo_window":      begin crw_test_amo_window t = new(env);         return t; end
      "squash_with_request": begin crw_test_squash_with_request t = new(env); return t; end
      "isa_ldst":           begin crw_test_isa t = new(env, "ldst");        return t; end
      "isa_amo":            begin crw_test_isa t = new(env, "amo");         return t; end
      "isa_lrsc":           begin crw_test_isa t = new(env, "lrsc");        return t; end
      default: begin
        crw_test t = crw_make_test_axi(name, env);
        if (t == null) t = crw_make_test_gaps(name, env);
        if (t == null) t = crw_make_test_guard(name, env);
        if (t == null) t = crw_make_test_progress(name, env);
        if (t == null) t = crw_make_test_rules(name, env);
        if (t == null) t = crw_make_test_ecc(name, env);
        if (t == null) t = crw_make_test_closure(name, env);
        if (t == null) t = crw_make_test_pair(name, env);
        if (t == null) t = crw_make_test_gate(name, env);
        if (t == null) t = crw_make_test_smepmp(name, env);
        if (t == null) t = crw_make_test_window(name, env);
        return t;
      end
    endcase
  endfunction

endpackage
