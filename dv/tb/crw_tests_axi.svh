// ============================================================================
// crw_tests_axi.svh : AXI slave tests at the top level
// ============================================================================

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_axi(string name, crw_env env);
  case (name)
    default: return null;
  endcase
endfunction
