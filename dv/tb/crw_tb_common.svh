// ============================================================================
// crw_tb_common.svh : shared clock count, error report and op record
// ============================================================================

localparam longint CRW_NEVER = 64'sd1 << 60;
localparam int     CRW_DMA   = 2;
localparam [4:0]   CRW_OP_NOP = 5'h1f;

// ---------------------------------------------------------------- run state
class crw_log;
  static longint now;
  static int     seed;
  static string  test_name = "none";
  static int     errors;
  static int     checks;
  static int     max_printed = 20;
  static int     by_kind[string];
  static bit     trace;
  static longint watchdog = 400000;

  static function void fail(string what, int hart, int tag, string op, bit [31:0] addr,
                            string expected, string seen);
    errors++;
    by_kind[what]++;
    if (errors <= max_printed) begin
      $display("crw_tb: ERROR %s: test %s seed %0d cycle %0d hart %0d tag %0d op %s addr 0x%08h expected %s seen %s",
               what, test_name, seed, now, hart, tag, op, addr, expected, seen);
    end
  endfunction

  static function void summary();
    foreach (by_kind[k]) $display("crw_tb: %0d errors of kind: %s", by_kind[k], k);
  endfunction

  static function void note(string text);
    $display("crw_tb: [%0d] %s", now, text);
  endfunction

  static function void measure(string name, real value, string target, bit met);
    $display("crw_tb: MEASURE %s = %0.3f (target %s)%s", name, value, target, met ? "" : " MISSED");
  endfunction
endclass

// ---------------------------------------------------------------- op helpers
function automatic bit crw_is_load(bit [4:0] op);
  return op inside {CRW_OP_LB, CRW_OP_LH, CRW_OP_LW, CRW_OP_LBU, CRW_OP_LHU};
endfunction

function automatic bit crw_is_store(bit [4:0] op);
  return op inside {CRW_OP_SB, CRW_OP_SH, CRW_OP_SW};
endfunction

function automatic bit crw_is_fence(bit [4:0] op);
  return op inside {CRW_OP_FENCE, CRW_OP_FENCE_TSO};
endfunction

function automatic bit crw_is_amo(bit [4:0] op);
  return op >= CRW_OP_AMOSWAP && op <= CRW_OP_AMOMAXU;
endfunction

function automatic bit crw_is_atomic(bit [4:0] op);
  return op == CRW_OP_LR || op == CRW_OP_SC || crw_is_amo(op);
endfunction

function automatic bit crw_has_data(bit [4:0] op);
  return crw_is_store(op) || op == CRW_OP_SC || crw_is_amo(op);
endfunction

function automatic bit crw_reads_mem(bit [4:0] op);
  return crw_is_load(op) || op == CRW_OP_LR || crw_is_amo(op);
endfunction

function automatic int crw_size(bit [4:0] op);
  if (crw_is_load(op) || crw_is_store(op)) return 1 << op[1:0];
  if (crw_is_atomic(op)) return 4;
  return 0;
endfunction

function automatic string crw_op_name(bit [4:0] op);
  case (op)
    CRW_OP_LB:        return "lb";
    CRW_OP_LH:        return "lh";
    CRW_OP_LW:        return "lw";
    CRW_OP_LBU:       return "lbu";
    CRW_OP_LHU:       return "lhu";
    CRW_OP_SB:        return "sb";
    CRW_OP_SH:        return "sh";
    CRW_OP_SW:        return "sw";
    CRW_OP_FENCE:     return "fence";
    CRW_OP_FENCE_TSO: return "fence.tso";
    CRW_OP_LR:        return "lr.w";
    CRW_OP_SC:        return "sc.w";
    CRW_OP_AMOSWAP:   return "amoswap.w";
    CRW_OP_AMOADD:    return "amoadd.w";
    CRW_OP_AMOXOR:    return "amoxor.w";
    CRW_OP_AMOAND:    return "amoand.w";
    CRW_OP_AMOOR:     return "amoor.w";
    CRW_OP_AMOMIN:    return "amomin.w";
    CRW_OP_AMOMAX:    return "amomax.w";
    CRW_OP_AMOMINU:   return "amominu.w";
    CRW_OP_AMOMAXU:   return "amomaxu.w";
    default:          return $sformatf("op%02h", op);
  endcase
endfunction

function automatic bit [31:0] crw_amo_apply(bit [4:0] op, bit [31:0] old, bit [31:0] operand);
  case (op)
    CRW_OP_AMOSWAP: return operand;
    CRW_OP_AMOADD:  return old + operand;
    CRW_OP_AMOXOR:  return old ^ operand;
    CRW_OP_AMOAND:  return old & operand;
    CRW_OP_AMOOR:   return old | operand;
    CRW_OP_AMOMIN:  return ($signed(old) < $signed(operand)) ? old : operand;
    CRW_OP_AMOMAX:  return ($signed(old) > $signed(operand)) ? old : operand;
    CRW_OP_AMOMINU: return (old < operand) ? old : operand;
    CRW_OP_AMOMAXU: return (old > operand) ? old : operand;
    default:        return old;
  endcase
endfunction

// ---------------------------------------------------------------- op record
// One object per program instruction. It is reissued after a squash, so the
// per-issue fields are cleared by start_issue().
class crw_op;
  bit [4:0]  op;
  bit [31:0] addr;
  bit        priv = CRW_PRIV_M;
  bit        aq;
  bit        rl;
  bit [3:0]  pred;
  bit [3:0]  succ;
  bit [31:0] sdata;
  int        data_delay = -1;
  int        commit_delay = -1;
  int        commit_early = -1;
  int        squash_at;
  bit        squash_self;
  bit        fresh_data;

  // final result
  bit        done;
  bit        killed;
  bit        fault;
  bit [3:0]  cause;
  bit [31:0] rdata;
  longint    t_issue;
  longint    t_rsp;
  int        issues;

  // current issue
  int        hart;
  longint    seq;
  bit [5:0]  tag;
  bit        issued;
  bit        data_sent;
  longint    t_data;
  bit        committed;
  longint    t_commit;
  bit        answered;
  bit        rsp_fault;
  bit [3:0]  rsp_cause;
  logic [31:0] rsp_data;
  bit        exp_fault;
  bit [3:0]  exp_cause;
  longint    sq_due;
  longint    read_floor;
  longint    commit_at;

  function new(bit [4:0] op = CRW_OP_LW, bit [31:0] addr = 0, bit [31:0] sdata = 0);
    this.op    = op;
    this.addr  = addr;
    this.sdata = sdata;
  endfunction

  function void start_issue();
    issued     = 0;
    data_sent  = 0;
    committed  = 0;
    answered   = 0;
    rsp_fault  = 0;
    exp_fault  = 0;
    sq_due     = -1;
    read_floor = 0;
    commit_at  = 0;
    issues++;
  endfunction

  function string name();
    return $sformatf("%s%s%s", crw_op_name(op), aq ? ".aq" : "", rl ? ".rl" : "");
  endfunction

  function bit need_commit();
    return crw_is_store(op) || crw_is_atomic(op);
  endfunction
endclass
