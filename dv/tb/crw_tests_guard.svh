// ============================================================================
// crw_tests_guard.svh : LR guard tests against held atomics
// ============================================================================

// ---------------------------------------------------------------- held atomic against a repeated LR
// Hart 0 arms a guard with an LR, and an AMO or SC of hart 1 to the other
// word of the granule is held by it. Hart 0 ends the guard with a second LR
// to the granule. The held op is still waiting, so that LR must arm no guard,
// and the held op is offered in the cycle after the guard ends. Nothing else
// uses its bank, so it is granted there and answers one cycle after the
// second LR. Hart 0's SC comes well after that and fails when the held op
// wrote the granule. The SC of hart 1 succeeds in the rounds in which hart 1
// took a reservation before hart 0's first LR, and fails in the others.
class crw_test_held_atomic_guard extends crw_test_gaps;
  localparam int SECOND_LR_GAP = 15;
  localparam int SC_GAP        = 20;

  function new(crw_env env);
    super.new(env);
  endfunction

  function crw_op atomic_op(bit [4:0] op, bit [31:0] addr, bit [31:0] data = 0);
    crw_op o = mk(op, addr, data);
    o.data_delay   = 0;
    o.commit_early = 1;
    return o;
  endfunction

  // kind 0: AMOADD, 1: SC with a reservation of hart 1, 2: SC without one
  task automatic round(int n, int kind);
    bit [31:0] granule = 32'h100 + 32'h108 * n;
    bit [31:0] other   = granule + 32'h800;
    crw_op     first   = atomic_op(CRW_OP_LR, granule);
    crw_op     second  = atomic_op(CRW_OP_LR, granule);
    crw_op     sc      = atomic_op(CRW_OP_SC, granule, 32'h55);
    crw_op     held;
    bit        held_writes;

    // hart 1 reservation, its guard ended by its own AMO elsewhere
    if (kind == 1) begin
      h[1].exec(atomic_op(CRW_OP_LR, granule + 4));
      h[1].exec(atomic_op(CRW_OP_AMOADD, other, 1));
    end

    held        = (kind == 0) ? atomic_op(CRW_OP_AMOADD, granule + 4, 1)
                              : atomic_op(CRW_OP_SC, granule + 4, $urandom());
    held_writes = kind != 2;

    h[0].exec(first);
    h[1].push(held);

    wait_edge(first.t_rsp + SECOND_LR_GAP);
    h[0].exec(second);
    wait_edge(second.t_rsp + SC_GAP);
    h[0].exec(sc);
    h[1].wait_done(held);

    check_op("held op not granted in the cycle after the guard ended", held, held.t_rsp == second.t_rsp + 1,
             $sformatf("response in cycle %0d", second.t_rsp + 1), $sformatf("cycle %0d", held.t_rsp));
    if (kind != 0) check_value("SC of hart 1 held by the guard", 1, held, held_writes ? 0 : 1, held.rdata);
    check_value("SC of hart 0 after the held op", 0, sc, held_writes ? 1 : 0, sc.rdata);
    crw_log::note($sformatf("round %0d: %s of hart 1 answered %0d cycles after the second LR, SC of hart 0 answered %0d",
                            n, held.name(), held.t_rsp - second.t_rsp, sc.rdata));
    wait_quiet();
  endtask

  virtual task body();
    for (int n = 0; n < 6; n++) begin
      bit [31:0] granule = 32'h100 + 32'h108 * n;
      h[0].push(mk(CRW_OP_SW, granule, $urandom()));
      h[0].push(mk(CRW_OP_SW, granule + 4, $urandom()));
      h[0].push(mk(CRW_OP_SW, granule + 32'h800, $urandom()));
    end
    drain(0);
    h[0].gap_pct = 0;
    h[1].gap_pct = 0;
    for (int n = 0; n < 6; n++) round(n, n % 3);
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_guard(string name, crw_env env);
  case (name)
    "held_atomic_guard": begin crw_test_held_atomic_guard t = new(env); return t; end
    default: return null;
  endcase
endfunction
