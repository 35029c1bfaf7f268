// ============================================================================
// crw_tests_model.svh : reference model checked on litmus sequences
// ============================================================================

// Drives hand-timed events into a private model. Each case names the
// outcome the model must accept and the one it must refuse.
class crw_test_model_litmus extends crw_test;
  crw_ref_model lm;
  longint       seq[2];

  function new(crw_env env);
    super.new(env);
    skip_readback = 1;
  endfunction

  function void fresh();
    lm  = new();
    lm.order_report = 0;
    seq = '{100, 100};
  endfunction

  function crw_op hart_op(int hart, bit [4:0] op, bit [31:0] addr, bit [31:0] data, longint t_issue,
                          bit [3:0] pred = 0, bit [3:0] succ = 0);
    crw_op o = new(op, addr, data);
    o.pred = pred;
    o.succ = succ;
    o.start_issue();
    o.hart    = hart;
    o.seq     = seq[hart]++;
    o.tag     = o.seq[5:0];
    o.issued  = 1;
    o.t_issue = t_issue;
    lm.on_issue(hart, o, t_issue);
    return o;
  endfunction

  function void commit(int hart, crw_op o, longint t);
    o.committed = 1;
    o.t_commit  = t;
    lm.on_commit(hart, o, t);
  endfunction

  function bit respond(int hart, crw_op o, longint t, bit [31:0] data);
    string expected;
    string seen;
    o.answered  = 1;
    o.t_rsp     = t;
    o.rsp_data  = data;
    o.rsp_fault = 0;
    o.rsp_cause = 0;
    return lm.on_response(hart, o, t, expected, seen);
  endfunction

  function void dma(bit [31:0] addr, bit [31:0] value, longint t_start, longint t_done);
    crw_write made[$];
    lm.dma_write(addr, addr[2] ? 8'hf0 : 8'h0f, {value, value}, t_start, made);
    lm.dma_write_done(made, CRW_AXI_OKAY, t_done);
  endfunction

  function bit dma_read(bit [31:0] addr, bit [31:0] value, longint t_start, longint t_done);
    string expected;
    return lm.dma_read_check(addr, addr[2] ? 8'hf0 : 8'h0f, {value, value}, t_start, t_done, expected);
  endfunction

  // A committed store of the hart that a FENCE W has drained by t_fence
  function void settled(int hart, bit [31:0] addr, bit [31:0] value, longint t);
    crw_op s = hart_op(hart, CRW_OP_SW, addr, value, t);
    crw_op f;
    void'(respond(hart, s, t + 2, 0));
    commit(hart, s, t + 3);
    f = hart_op(hart, CRW_OP_FENCE, 0, 0, t + 6, 4'b0011, 4'b0011);
  endfunction

  function void expect_outcome(string name, bit accepted, bit want);
    crw_log::checks++;
    if (accepted != want)
      crw_log::fail($sformatf("model litmus %s", name), -1, 0, "-", 0, want ? "accepted" : "refused",
                    accepted ? "accepted" : "refused");
  endfunction

  // Loads one value twice from a fresh copy of a case, once allowed and once not
  task automatic run_case(string name, int variant, bit [31:0] good, bit [31:0] bad);
    for (int pass = 0; pass < 2; pass++) begin
      bit ok;
      fresh();
      ok = play(variant, pass == 0 ? good : bad) && lm.order_errors == 0;
      expect_outcome($sformatf("%s value 0x%0h", name, pass == 0 ? good : bad), ok, pass == 0);
    end
  endtask

  function bit play(int variant, bit [31:0] value);
    bit [31:0] a = 32'h100;
    bit [31:0] b = 32'h208;
    crw_op     s;
    crw_op     l;
    crw_op     l2;
    crw_op     f;
    case (variant)
      // own buffered store forwards
      0: begin
        settled(1, a, 32'h11, 1);
        s = hart_op(0, CRW_OP_SW, a, 32'h22, 20);
        l = hart_op(0, CRW_OP_LW, a, 0, 21);
        return respond(0, l, 23, value);
      end
      // a DMA write after an own drained store wins
      1: begin
        settled(0, a, 32'h11, 1);
        dma(a, 32'h33, 30, 40);
        l = hart_op(0, CRW_OP_LW, a, 0, 50);
        return respond(0, l, 52, value);
      end
      // message passing with a FENCE R,R between the loads
      2: begin
        settled(0, a, 32'h0, 1);
        settled(0, b, 32'h0, 2);
        s = hart_op(1, CRW_OP_SW, a, 32'h44, 20);
        void'(respond(1, s, 22, 0));
        commit(1, s, 23);
        f = hart_op(1, CRW_OP_FENCE, 0, 0, 30, 4'b0001, 4'b0001);
        s = hart_op(1, CRW_OP_SW, b, 32'h55, 31);
        void'(respond(1, s, 33, 0));
        commit(1, s, 34);
        l = hart_op(0, CRW_OP_LW, b, 0, 40);
        f = hart_op(0, CRW_OP_FENCE, 0, 0, 41, 4'b0010, 4'b0010);
        l2 = hart_op(0, CRW_OP_LW, a, 0, 42);
        if (!respond(0, l, 50, 32'h55)) return 0;
        return respond(0, l2, 52, value);
      end
      // two loads of one word never go backwards
      3: begin
        dma(a, 32'h1, 10, 20);
        dma(a, 32'h2, 30, 40);
        l  = hart_op(0, CRW_OP_LW, a, 0, 25);
        l2 = hart_op(0, CRW_OP_LW, a, 0, 26);
        if (!respond(0, l, 45, 32'h2)) return 0;
        return respond(0, l2, 46, value);
      end
      // a squashed store is never seen
      4: begin
        settled(1, a, 32'h66, 1);
        s = hart_op(0, CRW_OP_SW, a, 32'h77, 20);
        lm.on_squash(0, s.seq);
        l = hart_op(0, CRW_OP_LW, a, 0, 30);
        return respond(0, l, 32, value);
      end
      // a committed and drained store is not lost
      5: begin
        settled(1, a, 32'h66, 1);
        settled(0, a, 32'h88, 20);
        l = hart_op(1, CRW_OP_LW, a, 0, 40);
        return respond(1, l, 42, value);
      end
      // SC without a reservation fails
      6: begin
        settled(0, a, 32'h0, 1);
        s = hart_op(0, CRW_OP_SC, a, 32'h99, 20);
        commit(0, s, 23);
        return respond(0, s, 26, value);
      end
      // without a reader fence the second load may be older
      7: begin
        settled(0, a, 32'h0, 1);
        settled(0, b, 32'h0, 2);
        s = hart_op(1, CRW_OP_SW, a, 32'h44, 20);
        void'(respond(1, s, 22, 0));
        commit(1, s, 23);
        s = hart_op(1, CRW_OP_SW, b, 32'h55, 31);
        void'(respond(1, s, 33, 0));
        commit(1, s, 34);
        l  = hart_op(0, CRW_OP_LW, b, 0, 40);
        l2 = hart_op(0, CRW_OP_LW, a, 0, 42);
        if (!respond(0, l, 50, 32'h55)) return 0;
        return respond(0, l2, 52, value);
      end
      // the DMA saw hart 0's write before hart 1's, so hart 1 may not read
      // hart 0's write after its own (the time bounds alone allow it)
      8: begin
        settled(0, a, 32'h0c0c0c0c, 1);
        s = hart_op(0, CRW_OP_SW, a, 32'h0a0a0a0a, 10);
        void'(respond(0, s, 12, 0));
        commit(0, s, 13);
        s = hart_op(1, CRW_OP_SW, a, 32'h0b0b0b0b, 10);
        void'(respond(1, s, 12, 0));
        commit(1, s, 13);
        if (!dma_read(a, 32'h0a0a0a0a, 20, 24)) return 0;
        if (!dma_read(a, 32'h0b0b0b0b, 30, 34)) return 0;
        l = hart_op(1, CRW_OP_LW, a, 0, 40);
        if (!respond(1, l, 42, value)) return 0;
        lm.retire_load(1, l);
        return 1;
      end
      // an AMO's write directly follows the write it read, so hart 0 may
      // not see the DMA write between the two
      9: begin
        settled(0, a, 32'h11111111, 1);
        dma(a, 32'h22222222, 30, 60);
        s = hart_op(1, CRW_OP_AMOADD, a, 32'h01010101, 35);
        commit(1, s, 36);
        if (!respond(1, s, 40, 32'h11111111)) return 0;
        l = hart_op(0, CRW_OP_LW, a, 0, 41);
        if (!respond(0, l, 43, 32'h22222222)) return 0;
        lm.retire_load(0, l);
        l2 = hart_op(0, CRW_OP_LW, a, 0, 44);
        if (!respond(0, l2, 46, value)) return 0;
        lm.retire_load(0, l2);
        return 1;
      end
      // an AMO cut by reset leaves the old word or its result
      10: begin
        settled(0, a, 32'h11111111, 1);
        s = hart_op(1, CRW_OP_AMOADD, a, 32'h01010101, 20);
        commit(1, s, 21);
        lm.atomic_cut(1, s, 24);
        lm.on_reset(24);
        l = hart_op(0, CRW_OP_LW, a, 0, 40);
        return respond(0, l, 42, value);
      end
    endcase
    return 0;
  endfunction

  virtual task body();
    bit        f;
    bit [3:0]  c;
    crw_op     o;
    run_case("forwarding", 0, 32'h22, 32'h11);
    run_case("DMA after drained store", 1, 32'h33, 32'h11);
    run_case("message passing", 2, 32'h44, 32'h0);
    run_case("CoRR", 3, 32'h2, 32'h1);
    run_case("squashed store", 4, 32'h66, 32'h77);
    run_case("lost store", 5, 32'h88, 32'h66);
    run_case("SC without LR", 6, 32'h1, 32'h0);
    run_case("load reordering allowed", 7, 32'h0, 32'h12);
    run_case("one write order for all agents", 8, 32'h0b0b0b0b, 32'h0a0a0a0a);
    run_case("AMO write directly after the write it read", 9, 32'h22222222, 32'h12121212);
    run_case("AMO cut by reset, result or operand", 10, 32'h12121212, 32'h01010101);
    run_case("AMO cut by reset, old word or other value", 10, 32'h11111111, 32'h13131313);

    // fault prediction
    fresh();
    o = new(CRW_OP_LW, 32'h100);
    o.priv = CRW_PRIV_U;
    lm.expect_fault(0, o, f, c);
    expect_outcome("U-mode load without PMP entry faults", f && c == CRW_CAUSE_LD_ACC, 1);
    o = new(CRW_OP_AMOADD, 32'h2_0002);
    lm.expect_fault(0, o, f, c);
    expect_outcome("misaligned AMO outside the window is cause 6", f && c == CRW_CAUSE_ST_MIS, 1);
    lm.pmp[0].csr_write(CRW_CSR_PMPADDR0, 32'h104 >> 2);
    lm.pmp[0].csr_write(CRW_CSR_PMPCFG0, 32'h0000_000b);
    o = new(CRW_OP_LW, 32'h102);
    o.priv = CRW_PRIV_U;
    lm.expect_fault(0, o, f, c);
    expect_outcome("split word with only the upper word denied", f && c == CRW_CAUSE_LD_ACC, 1);
    o.addr = 32'h0fe;
    lm.expect_fault(0, o, f, c);
    expect_outcome("split word inside a TOR region", !f, 1);
  endtask
endclass
