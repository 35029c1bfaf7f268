// ============================================================================
// crw_amo_chk.sv : AMO ALU, reservation and guard assertions
// ============================================================================

module crw_amo_chk (
    clk,
    rst_ni,
    amo_old,
    amo_operand,
    amo_func,
    amo_result,
    st_valid,
    st_kind,
    st_dwaddr,
    sc_ok,
    lr_gnt,
    sc_gnt,
    wr_valid,
    wr_dwaddr,
    wr_gnt,
    lr_ue,
    guard_valid,
    guard_dwaddr
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  localparam integer H  = CRW_NUM_HARTS;
  localparam integer A  = CRW_NUM_AGENTS;
  localparam integer DW = CRW_DWADDR_W;
  localparam integer XW = CRW_XLEN;

  input logic                                   clk;
  input logic                                   rst_ni;
  input logic [CRW_NUM_BANKS*XW-1:0]            amo_old;
  input logic [CRW_NUM_BANKS*XW-1:0]            amo_operand;
  input logic [CRW_NUM_BANKS*CRW_AMO_FN_W-1:0]  amo_func;
  input logic [CRW_NUM_BANKS*XW-1:0]            amo_result;
  input logic [H*2-1:0]                         st_valid;
  input logic [H*CRW_KIND_W-1:0]                st_kind;
  input logic [H*DW-1:0]                        st_dwaddr;
  input logic [H-1:0]                           sc_ok;
  input logic [H-1:0]                           lr_gnt;
  input logic [H-1:0]                           sc_gnt;
  input logic [A-1:0]                           wr_valid;
  input logic [A*DW-1:0]                        wr_dwaddr;
  input logic [A-1:0]                           wr_gnt;
  input logic [H-1:0]                           lr_ue;
  input logic [H-1:0]                           guard_valid;
  input logic [H*DW-1:0]                        guard_dwaddr;

  `include "crw_chk_reset.svh"

  // The reset disables the properties and also clears the shadow state, which
  // the linter reports as a mixed use of one net.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst_ni !== 1'b1 || !reset_seen);

  function automatic logic [DW-1:0] st_addr(input int h);
    return st_dwaddr[h*DW+:DW];
  endfunction

  function automatic logic [CRW_KIND_W-1:0] kind(input int h);
    return st_kind[h*CRW_KIND_W+:CRW_KIND_W];
  endfunction

  // ==========================================================================
  // ALU results
  // ==========================================================================

  function automatic logic [XW-1:0] amo_ref(input logic [3:0] fn, input logic [XW-1:0] old,
                                            input logic [XW-1:0] opd);

    case (fn)
      CRW_AMO_SWAP: return opd;
      CRW_AMO_ADD:  return old + opd;
      CRW_AMO_XOR:  return old ^ opd;
      CRW_AMO_AND:  return old & opd;
      CRW_AMO_OR:   return old | opd;
      CRW_AMO_MIN:  return ($signed(old) < $signed(opd)) ? old : opd;
      CRW_AMO_MAX:  return ($signed(old) > $signed(opd)) ? old : opd;
      CRW_AMO_MINU: return (old < opd) ? old : opd;
      CRW_AMO_MAXU: return (old > opd) ? old : opd;
      default:      return 'x;
    endcase
  endfunction

  // The ALUs run every cycle and the bank takes a result only for an AMO
  // grant, so every known function is checked in every cycle.
  for (genvar b = 0; b < CRW_NUM_BANKS; b++) begin : g_alu
    a_result : assert property (
        amo_func[b*4+:4] <= CRW_AMO_MAXU && !$isunknown(amo_old[b*XW+:XW])
        && !$isunknown(amo_operand[b*XW+:XW])
        |-> amo_result[b*XW+:XW]
            == amo_ref(amo_func[b*4+:4], amo_old[b*XW+:XW], amo_operand[b*XW+:XW]));
  end

  // ==========================================================================
  // Shadow reservations
  // ==========================================================================

  // Written from the rules as events in order: the LR sets, then the SC and
  // every memory-changing write of another agent granted in the cycle clear.
  logic [H-1:0]    resv;
  logic [DW-1:0]   resv_addr [H];
  logic [H-1:0]    sc_ok_ref;

  always_comb begin
    for (int h = 0; h < H; h++) begin
      sc_ok_ref[h] = |st_valid[h*2+:2] && kind(h) == CRW_KIND_SC && resv[h]
                     && resv_addr[h] == st_addr(h);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      resv <= '0;
      for (int h = 0; h < H; h++) resv_addr[h] <= '0;
    end else begin
      for (int h = 0; h < H; h++) begin
        logic          v;
        logic [DW-1:0] ad;
        v  = resv[h];
        ad = resv_addr[h];
        // a write granted with an LR is ordered before it
        for (int a = 0; a < A; a++) begin
          logic writes;
          writes = wr_gnt[a] && !(a < H && kind(a) == CRW_KIND_SC && !sc_ok_ref[a]);
          if (a != h && writes && wr_dwaddr[a*DW+:DW] == ad) v = 1'b0;
        end
        if (lr_ue[h]) v = 1'b0;
        if (lr_gnt[h]) begin
          v  = 1'b1;
          ad = st_addr(h);
        end
        if (sc_gnt[h]) v = 1'b0;
        resv[h]      <= v;
        resv_addr[h] <= ad;
      end
    end
  end

  for (genvar h = 0; h < H; h++) begin : g_hart
    a_sc_ok : assert property (sc_ok[h] == sc_ok_ref[h]);

    // ------------------------------------------------------------ lane kinds
    a_lr_kind : assert property (lr_gnt[h] |-> st_kind[h*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_LR);
    a_sc_kind : assert property (sc_gnt[h] |-> st_kind[h*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_SC);

    // ------------------------------------------------------------ guard arms on LR only
    a_arm : assert property (
        guard_valid[h] && !$past(guard_valid[h])
        |-> $past(lr_gnt[h]) && guard_dwaddr[h*DW+:DW] == $past(st_dwaddr[h*DW+:DW]));
    a_rearm : assert property (
        guard_valid[h] && $past(guard_valid[h])
        && guard_dwaddr[h*DW+:DW] != $past(guard_dwaddr[h*DW+:DW])
        |-> $past(lr_gnt[h]));

    // ------------------------------------------------------------ guard ends
    a_end_sc : assert property (sc_gnt[h] |=> !guard_valid[h]);
    a_end_write : assert property (wr_gnt[h] && !lr_gnt[h] |=> !guard_valid[h]);
    a_end_ue : assert property (lr_ue[h] && !lr_gnt[h] |=> !guard_valid[h]);

    // ------------------------------------------------------------ guard length
    int unsigned age;
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) age <= 0;
      else if (!guard_valid[h] || lr_gnt[h]) age <= 0;
      else age <= age + 1;
    end
    a_length : assert property (guard_valid[h] |-> age < CRW_GUARD_CYCLES);
  end

  // ==========================================================================
  // Guard exclusion
  // ==========================================================================

  for (genvar a = 0; a < A; a++) begin : g_agent
    a_grant_valid : assert property (wr_gnt[a] |-> wr_valid[a]);
  end

  a_one_guard : assert property (
      !(guard_valid[0] && guard_valid[1] && guard_dwaddr[0+:DW] == guard_dwaddr[DW+:DW]));

  a_reset : assert property (@(posedge clk) disable iff (!reset_seen) !rst_ni |-> guard_valid == '0 && sc_ok == '0);

  c_tie : cover property (lr_gnt[0] && lr_gnt[1] && st_dwaddr[0+:DW] == st_dwaddr[DW+:DW]);
  c_same_cycle_write : cover property (lr_gnt[0] && wr_gnt[2] && wr_dwaddr[2*DW+:DW] == st_dwaddr[0+:DW]);

endmodule

bind crw_amo crw_amo_chk u_crw_amo_chk (.*);
