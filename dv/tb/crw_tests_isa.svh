// ============================================================================
// crw_tests_isa.svh : replay of instruction-set simulator memory traces
// ============================================================================

// Replays one trace of memory operations, logged by the instruction-set
// simulator, through hart 0 under random timing. Hart 1 and DMA run random
// traffic outside the trace's granules. Checks every response against the
// trace's expected data, besides the reference model's own checks. The trace
// is read at run time from +ISA_TRACE=<file>, by default the trace of the
// same name in the ISA case folder.
class crw_test_isa extends crw_test;
  string trace_name;
  bit    stop;

  function new(crw_env env, string trace_name);
    super.new(env);
    this.trace_name = trace_name;
  endfunction

  function bit op_code(string name, output bit [4:0] op);
    string n = name.toupper();
    if (n.len() > 2 && n.substr(n.len() - 2, n.len() - 1) == ".W") n = n.substr(0, n.len() - 3);
    case (n)
      "LB":        op = CRW_OP_LB;
      "LH":        op = CRW_OP_LH;
      "LW":        op = CRW_OP_LW;
      "LBU":       op = CRW_OP_LBU;
      "LHU":       op = CRW_OP_LHU;
      "SB":        op = CRW_OP_SB;
      "SH":        op = CRW_OP_SH;
      "SW":        op = CRW_OP_SW;
      "FENCE":     op = CRW_OP_FENCE;
      "FENCE.TSO": op = CRW_OP_FENCE_TSO;
      "LR":        op = CRW_OP_LR;
      "SC":        op = CRW_OP_SC;
      "AMOSWAP":   op = CRW_OP_AMOSWAP;
      "AMOADD":    op = CRW_OP_AMOADD;
      "AMOXOR":    op = CRW_OP_AMOXOR;
      "AMOAND":    op = CRW_OP_AMOAND;
      "AMOOR":     op = CRW_OP_AMOOR;
      "AMOMIN":    op = CRW_OP_AMOMIN;
      "AMOMAX":    op = CRW_OP_AMOMAX;
      "AMOMINU":   op = CRW_OP_AMOMINU;
      "AMOMAXU":   op = CRW_OP_AMOMAXU;
      default:     return 0;
    endcase
    return 1;
  endfunction

  task automatic background();
    while (!stop) begin
      if (h[1].prog.size() < 2) random_ops(1, CRW_TB_PRIV1, 1024, 4, 40, 3, 2, 10);
      if (dma.pending() < 3 && $urandom_range(0, 3) == 0) dma.random_burst(CRW_TB_DMA, 1024, 0);
      env.cycles(1);
    end
  endtask

  virtual task body();
    string     path;
    int        fd;
    int        line_no = 0;
    string     line;
    crw_op     ops[$];
    bit [31:0] rsp[$];
    int        lines[$];
    int        mismatches = 0;

    path = {"dv/tests/cases/isa/", trace_name, ".trace"};
    void'($value$plusargs("ISA_TRACE=%s", path));
    fd = $fopen(path, "r");
    if (fd == 0) begin
      crw_log::fail("ISA trace not readable", 0, 0, "-", 0, path, "no file");
      return;
    end

    // one op a line: OP ADDR AQ RL SD RSP
    while (!$feof(fd)) begin
      string     opname;
      string     sd;
      bit [31:0] addr;
      bit [31:0] expected;
      int        aq;
      int        rl;
      bit [4:0]  op;
      int        fields;
      line = "";
      void'($fgets(line, fd));
      line_no++;
      if (line.len() == 0) continue;
      fields = $sscanf(line, "%s %h %d %d %s %h", opname, addr, aq, rl, sd, expected);
      if (fields <= 0 || opname.len() == 0 || opname.substr(0, 0) == "#") continue;
      if (fields != 6 || !op_code(opname, op)) begin
        crw_log::fail("ISA trace line not understood", 0, 0, "-", 0, "OP ADDR AQ RL SD RSP",
                      $sformatf("%s line %0d: %s", path, line_no, line));
        continue;
      end
      begin
        crw_op o = mk(op, addr, (sd == "-") ? 32'h0 : sd.atohex());
        o.aq = aq[0];
        o.rl = rl[0];
        if (op == CRW_OP_FENCE) begin
          o.pred = 4'b0011;
          o.succ = 4'b0011;
        end
        ops.push_back(o);
        rsp.push_back(expected);
        lines.push_back(line_no);
      end
    end
    $fclose(fd);
    crw_log::note($sformatf("%s: %0d operations", path, ops.size()));
    expect_true(ops.size() > 0, "ISA trace holds no operation", 0, 0, "operations", path);

    // random timing on hart 0, other traffic elsewhere
    h[0].gap_pct          = $urandom_range(0, 40);
    h[0].max_data_delay   = 6;
    h[0].same_cycle_pct   = 30;
    h[0].commit_delay_max = 4;
    crw_log::note($sformatf("hart 0: gaps %0d%%, store data up to 6 cycles late, commit up to 4 cycles late",
                            h[0].gap_pct));
    preload(1, CRW_TB_PRIV1, 1024);
    preload(1, CRW_TB_DMA, 1024);
    fork background(); join_none
    foreach (ops[i]) h[0].push(ops[i]);
    h[0].wait_quiet();
    stop = 1;
    wait_quiet();

    foreach (ops[i]) begin
      crw_log::checks++;
      if (ops[i].killed || ops[i].fault || ops[i].rdata !== rsp[i]) begin
        mismatches++;
        crw_log::fail($sformatf("ISA trace response (line %0d)", lines[i]), 0, ops[i].tag, ops[i].name(),
                      ops[i].addr, $sformatf("0x%08h", rsp[i]),
                      ops[i].fault ? $sformatf("fault cause %0d", ops[i].cause) : $sformatf("0x%08h", ops[i].rdata));
      end
    end
    crw_log::note($sformatf("%0d of %0d trace responses differ", mismatches, ops.size()));
  endtask
endclass
