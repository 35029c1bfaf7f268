// ============================================================================
// crw_tests_gaps.svh : tests of single specification rules
// ============================================================================

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_gaps(string name, crw_env env);
  case (name)
    "isa_misaligned": begin crw_test_isa t = new(env, "misaligned"); return t; end
    default: return null;
  endcase
endfunction
