// ============================================================================
// crw_ecc.v : ECC registers, scrubber, initialization and injection
// ============================================================================

module crw_ecc (
    clk,
    rst_ni,
    csr0_req_valid,
    csr0_req_write,
    csr0_req_addr,
    csr0_req_wdata,
    csr0_rsp_valid,
    csr0_rsp_rdata,
    csr0_rsp_error,
    csr1_req_valid,
    csr1_req_write,
    csr1_req_addr,
    csr1_req_wdata,
    csr1_rsp_valid,
    csr1_rsp_rdata,
    csr1_rsp_error,
    err_ce,
    err_ue,
    err_syndrome,
    err_row,
    err_agent,
    scrub_req,
    scrub_row,
    scrub_ack,
    init_busy,
    init_row,
    inj_armed,
    inj_flip,
    inj_double,
    inj_used,
    ecc_irq
);

  `include "crw_geometry.vh"
  `include "crw_csr.vh"
  `include "crw_ecc.vh"

  // verilog_format: off
  input  wire                                      clk;
  input  wire                                      rst_ni;

  // ---------------------------------------------------------------- CSR, hart 0
  input  wire                                      csr0_req_valid;
  input  wire                                      csr0_req_write;
  input  wire [CRW_CSR_ADDR_W-1:0]                 csr0_req_addr;
  input  wire [CRW_XLEN-1:0]                       csr0_req_wdata;
  output wire                                      csr0_rsp_valid;
  output wire [CRW_XLEN-1:0]                       csr0_rsp_rdata;
  output wire                                      csr0_rsp_error;

  // ---------------------------------------------------------------- CSR, hart 1
  input  wire                                      csr1_req_valid;
  input  wire                                      csr1_req_write;
  input  wire [CRW_CSR_ADDR_W-1:0]                 csr1_req_addr;
  input  wire [CRW_XLEN-1:0]                       csr1_req_wdata;
  output wire                                      csr1_rsp_valid;
  output wire [CRW_XLEN-1:0]                       csr1_rsp_rdata;
  output wire                                      csr1_rsp_error;

  // ---------------------------------------------------------------- bank error events
  input  wire [CRW_NUM_BANKS-1:0]                  err_ce;
  input  wire [CRW_NUM_BANKS-1:0]                  err_ue;
  input  wire [CRW_NUM_BANKS*CRW_SYND_W-1:0]       err_syndrome;
  input  wire [CRW_NUM_BANKS*CRW_ROW_W-1:0]        err_row;
  input  wire [CRW_NUM_BANKS*CRW_ERR_AGENT_W-1:0]  err_agent;

  // ---------------------------------------------------------------- scrubber
  output wire [CRW_NUM_BANKS-1:0]                  scrub_req;
  output wire [CRW_NUM_BANKS*CRW_ROW_W-1:0]        scrub_row;
  input  wire [CRW_NUM_BANKS-1:0]                  scrub_ack;

  // ---------------------------------------------------------------- initialization
  output wire                                      init_busy;
  output wire [CRW_ROW_W-1:0]                      init_row;

  // ---------------------------------------------------------------- injection
  output wire [CRW_NUM_HARTS-1:0]                  inj_armed;
  output wire [CRW_NUM_HARTS*CRW_CW_W-1:0]         inj_flip;
  output wire [CRW_NUM_HARTS-1:0]                  inj_double;
  input  wire [CRW_NUM_HARTS-1:0]                  inj_used;

  // ---------------------------------------------------------------- interrupt
  output wire                                      ecc_irq;
  // verilog_format: on

  // ---------------------------------------------------------------- local constants
  localparam integer NUM_BANKS = CRW_NUM_BANKS;
  localparam integer NUM_HARTS = CRW_NUM_HARTS;
  localparam integer ADDR_W = CRW_ROW_W + CRW_BANK_W;
  localparam integer ADDR_LO = 2;
  localparam integer ADD_W = 4;
  localparam integer INJ_BIT_W = CRW_CW_BIT_W;
  localparam [INJ_BIT_W-1:0] INJ_BIT_END = CRW_CW_W[INJ_BIT_W-1:0];
  localparam [CRW_ECC_CNT_W-1:0] CNT_MAX = {CRW_ECC_CNT_W{1'b1}};
  localparam [CRW_SCRUB_PASS_W-1:0] PASS_MAX = {CRW_SCRUB_PASS_W{1'b1}};

  genvar h;
  genvar b;
  genvar k;

  // ================================================================ CSR decode
  wire [     NUM_HARTS-1:0] req_valid;
  wire [     NUM_HARTS-1:0] req_write;
  wire [CRW_CSR_ADDR_W-1:0] req_addr  [0:NUM_HARTS-1];
  wire [      CRW_XLEN-1:0] req_wdata [0:NUM_HARTS-1];

  wire [     NUM_HARTS-1:0] req_hit;
  wire [     NUM_HARTS-1:0] wr_ctl;
  wire [     NUM_HARTS-1:0] wr_scrub;
  wire [     NUM_HARTS-1:0] wr_rec;
  wire [     NUM_HARTS-1:0] wr_cnt;
  wire [     NUM_HARTS-1:0] wr_inj;

  assign req_valid    = {csr1_req_valid, csr0_req_valid};
  assign req_write    = {csr1_req_write, csr0_req_write};
  assign req_addr[0]  = csr0_req_addr;
  assign req_addr[1]  = csr1_req_addr;
  assign req_wdata[0] = csr0_req_wdata;
  assign req_wdata[1] = csr1_req_wdata;

  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_decode
      wire write_ok;

      assign req_hit[h] = (req_addr[h] >= CRW_CSR_ECCCTL) && (req_addr[h] <= CRW_CSR_ECCINJ);
      assign write_ok = req_valid[h] && req_write[h];
      assign wr_ctl[h] = write_ok && (req_addr[h] == CRW_CSR_ECCCTL);
      assign wr_scrub[h] = write_ok && (req_addr[h] == CRW_CSR_ECCSCRUB);
      assign wr_rec[h] = write_ok && (req_addr[h] == CRW_CSR_ECCREC);
      assign wr_cnt[h] = write_ok && (req_addr[h] == CRW_CSR_ECCCNT);
      assign wr_inj[h] = write_ok && (req_addr[h] == CRW_CSR_ECCINJ);
    end
  endgenerate

  // ================================================================ eccctl
  // Writes of both harts in one cycle are applied hart 0 first, so hart 1
  // wins every RW field. INIT only starts, so either write can start it.
  reg                  scrub_en_q;
  reg                  ceie_q;
  reg                  ueie_q;
  reg                  init_busy_q;
  reg  [CRW_ROW_W-1:0] init_row_q;

  wire [ CRW_XLEN-1:0] ctl_wdata;
  wire                 ctl_write;
  wire                 scrub_en_d;
  wire                 init_start;
  wire                 init_last;
  wire                 init_busy_d;

  assign ctl_write = |wr_ctl;
  assign ctl_wdata = wr_ctl[1] ? req_wdata[1] : req_wdata[0];
  assign scrub_en_d = ctl_write ? ctl_wdata[CRW_ECCCTL_SCRUB] : scrub_en_q;
  assign init_start  = !init_busy_q
                       && ((wr_ctl[0] && req_wdata[0][CRW_ECCCTL_INIT])
                           || (wr_ctl[1] && req_wdata[1][CRW_ECCCTL_INIT]));
  assign init_last = init_busy_q && (&init_row_q);
  assign init_busy_d = init_start || (init_busy_q && !init_last);

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_en_q  <= 1'b0;
      ceie_q      <= 1'b0;
      ueie_q      <= 1'b0;
      init_busy_q <= 1'b0;
      init_row_q  <= {CRW_ROW_W{1'b0}};
    end else begin
      scrub_en_q  <= scrub_en_d;
      init_busy_q <= init_busy_d;
      if (ctl_write) begin
        ceie_q <= ctl_wdata[CRW_ECCCTL_CEIE];
        ueie_q <= ctl_wdata[CRW_ECCCTL_UEIE];
      end
      if (init_busy_q) begin
        init_row_q <= init_row_q + 1'b1;
      end
    end
  end

  // ================================================================ scrubber
  reg  [ CRW_SCRUB_IVL_W-1:0] interval_q;
  reg  [ CRW_SCRUB_IVL_W-1:0] ivl_count_q;
  reg  [CRW_SCRUB_PASS_W-1:0] passes_q;
  reg  [       NUM_BANKS-1:0] pending_q;
  reg  [       NUM_BANKS-1:0] wrapped_q;
  reg  [       CRW_ROW_W-1:0] scrub_ptr_q   [0:NUM_BANKS-1];

  wire                        ivl_run;
  wire                        ivl_tick;
  wire [       NUM_BANKS-1:0] scrub_advance;
  wire [       NUM_BANKS-1:0] scrub_wrap;
  wire [       NUM_BANKS-1:0] wrapped_seen;
  wire                        pass_done;

  // The interval counter clears while scrubbing is off and holds while an
  // initialization runs. A new interval below the count takes effect at once.
  assign ivl_run      = scrub_en_q && !init_busy_q;
  assign ivl_tick     = ivl_run && (ivl_count_q >= interval_q);

  // A pass is counted in the cycle after the last bank wraps, which keeps
  // the late scrub_ack of the banks off the PASSES adder.
  assign wrapped_seen = wrapped_q | scrub_wrap;
  assign pass_done    = &wrapped_q;

  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_scrub
      assign scrub_advance[b] = scrub_ack[b] && pending_q[b];
      assign scrub_wrap[b]    = scrub_advance[b] && (&scrub_ptr_q[b]);
      assign scrub_row[b*CRW_ROW_W+:CRW_ROW_W] = scrub_ptr_q[b];
    end
  endgenerate

  always @(posedge clk or negedge rst_ni) begin : p_scrub
    integer i;
    if (!rst_ni) begin
      interval_q  <= CRW_SCRUB_IVL_RST;
      ivl_count_q <= {CRW_SCRUB_IVL_W{1'b0}};
      passes_q    <= {CRW_SCRUB_PASS_W{1'b0}};
      pending_q   <= {NUM_BANKS{1'b0}};
      wrapped_q   <= {NUM_BANKS{1'b0}};
      for (i = 0; i < NUM_BANKS; i = i + 1) begin
        scrub_ptr_q[i] <= {CRW_ROW_W{1'b0}};
      end
    end else begin
      if (wr_scrub[1]) begin
        interval_q <= req_wdata[1][CRW_SCRUB_IVL_W-1:0];
      end else if (wr_scrub[0]) begin
        interval_q <= req_wdata[0][CRW_SCRUB_IVL_W-1:0];
      end

      if (!scrub_en_q || ivl_tick) begin
        ivl_count_q <= {CRW_SCRUB_IVL_W{1'b0}};
      end else if (ivl_run) begin
        ivl_count_q <= ivl_count_q + 1'b1;
      end

      // A tick in the cycle of an acknowledge sets the flag again, so a
      // zero interval gives a scrub read in every idle cycle. Pending flags
      // clear as soon as scrubbing is switched off or an initialization is
      // due, so scrub_req is never high while init_busy is.
      if (scrub_en_d && !init_busy_d) begin
        pending_q <= {NUM_BANKS{ivl_tick}} | (pending_q & ~scrub_advance);
      end else begin
        pending_q <= {NUM_BANKS{1'b0}};
      end

      wrapped_q <= pass_done ? scrub_wrap : wrapped_seen;
      if (pass_done && (passes_q != PASS_MAX)) begin
        passes_q <= passes_q + 1'b1;
      end

      for (i = 0; i < NUM_BANKS; i = i + 1) begin
        if (scrub_advance[i]) begin
          scrub_ptr_q[i] <= scrub_ptr_q[i] + 1'b1;
        end
      end
    end
  end

  assign scrub_req = pending_q;
  assign init_busy = init_busy_q;
  assign init_row  = init_row_q;

  // ================================================================ error events
  // A bank that flags both kinds is taken as a UE.
  wire [NUM_BANKS-1:0] err_hit;
  wire [NUM_BANKS-1:0] err_ce_only;
  wire                 err_any;
  wire                 err_ue_any;
  wire                 err_several;

  assign err_hit     = err_ce | err_ue;
  assign err_ce_only = err_ce & ~err_ue;
  assign err_any     = |err_hit;
  assign err_ue_any  = |err_ue;
  assign err_several = |(err_hit & (err_hit - 1'b1));

  // ---------------------------------------------------------------- lowest UE, else lowest CE
  reg [     CRW_BANK_W-1:0] pick_bank;
  reg [     CRW_SYND_W-1:0] pick_syndrome;
  reg [      CRW_ROW_W-1:0] pick_row;
  reg [CRW_ERR_AGENT_W-1:0] pick_agent;

  always @(*) begin : p_pick
    integer                 i;
    reg     [NUM_BANKS-1:0] candidates;
    candidates = err_ue_any ? err_ue : err_hit;
    pick_bank  = {CRW_BANK_W{1'b0}};
    for (i = NUM_BANKS - 1; i >= 0; i = i - 1) begin
      if (candidates[i]) begin
        pick_bank = i[CRW_BANK_W-1:0];
      end
    end
    pick_syndrome = err_syndrome[pick_bank*CRW_SYND_W+:CRW_SYND_W];
    pick_row      = err_row[pick_bank*CRW_ROW_W+:CRW_ROW_W];
    pick_agent    = err_agent[pick_bank*CRW_ERR_AGENT_W+:CRW_ERR_AGENT_W];
  end

  // ---------------------------------------------------------------- counts per cycle
  reg [ADD_W-1:0] ce_add;
  reg [ADD_W-1:0] ue_add;

  always @(*) begin : p_count
    integer i;
    ce_add = {ADD_W{1'b0}};
    ue_add = {ADD_W{1'b0}};
    for (i = 0; i < NUM_BANKS; i = i + 1) begin
      ce_add = ce_add + {{(ADD_W - 1) {1'b0}}, err_ce_only[i]};
      ue_add = ue_add + {{(ADD_W - 1) {1'b0}}, err_ue[i]};
    end
  end

  // ================================================================ eccrec and eccaddr
  reg                        rec_valid_q;
  reg                        rec_ue_q;
  reg                        rec_ovf_q;
  reg  [CRW_ERR_AGENT_W-1:0] rec_agent_q;
  reg  [     CRW_SYND_W-1:0] rec_syndrome_q;
  reg  [         ADDR_W-1:0] rec_addr_q;

  wire                       rec_clear;
  wire                       base_valid;
  wire                       base_ue;
  wire                       base_ovf;
  wire                       rec_take;

  // The clear comes first, then the errors of the same cycle.
  assign rec_clear  = (wr_rec[0] && req_wdata[0][CRW_ECCREC_VALID])
                      || (wr_rec[1] && req_wdata[1][CRW_ECCREC_VALID]);
  assign base_valid = rec_valid_q && !rec_clear;
  assign base_ue = rec_ue_q && !rec_clear;
  assign base_ovf = rec_ovf_q && !rec_clear;
  assign rec_take = err_any && (!base_valid || (!base_ue && err_ue_any));

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q    <= 1'b0;
      rec_ue_q       <= 1'b0;
      rec_ovf_q      <= 1'b0;
      rec_agent_q    <= {CRW_ERR_AGENT_W{1'b0}};
      rec_syndrome_q <= {CRW_SYND_W{1'b0}};
      rec_addr_q     <= {ADDR_W{1'b0}};
    end else begin
      if (rec_take) begin
        rec_valid_q    <= 1'b1;
        rec_ue_q       <= err_ue_any;
        rec_agent_q    <= pick_agent;
        rec_syndrome_q <= pick_syndrome;
        rec_addr_q     <= {pick_row, pick_bank};
      end else if (rec_clear) begin
        rec_valid_q    <= 1'b0;
        rec_ue_q       <= 1'b0;
        rec_agent_q    <= {CRW_ERR_AGENT_W{1'b0}};
        rec_syndrome_q <= {CRW_SYND_W{1'b0}};
        rec_addr_q     <= {ADDR_W{1'b0}};
      end

      rec_ovf_q <= base_ovf || (err_any && (base_valid || err_several));
    end
  end

  // ================================================================ ecccnt
  reg  [CRW_ECC_CNT_W-1:0] ce_count_q;
  reg  [CRW_ECC_CNT_W-1:0] ue_count_q;

  wire [     CRW_XLEN-1:0] cnt_wdata;
  wire [CRW_ECC_CNT_W-1:0] ce_base;
  wire [CRW_ECC_CNT_W-1:0] ue_base;
  wire [  CRW_ECC_CNT_W:0] ce_sum;
  wire [  CRW_ECC_CNT_W:0] ue_sum;

  assign cnt_wdata = wr_cnt[1] ? req_wdata[1] : req_wdata[0];
  assign ce_base   = (|wr_cnt) ? cnt_wdata[CRW_ECC_CNT_W-1:0] : ce_count_q;
  assign ue_base   = (|wr_cnt) ? cnt_wdata[CRW_ECCCNT_UE_LO+:CRW_ECC_CNT_W] : ue_count_q;
  assign ce_sum    = {1'b0, ce_base} + {{(CRW_ECC_CNT_W + 1 - ADD_W) {1'b0}}, ce_add};
  assign ue_sum    = {1'b0, ue_base} + {{(CRW_ECC_CNT_W + 1 - ADD_W) {1'b0}}, ue_add};

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_count_q <= {CRW_ECC_CNT_W{1'b0}};
      ue_count_q <= {CRW_ECC_CNT_W{1'b0}};
    end else begin
      ce_count_q <= ce_sum[CRW_ECC_CNT_W] ? CNT_MAX : ce_sum[CRW_ECC_CNT_W-1:0];
      ue_count_q <= ue_sum[CRW_ECC_CNT_W] ? CNT_MAX : ue_sum[CRW_ECC_CNT_W-1:0];
    end
  end

  // ================================================================ interrupt
  reg irq_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= rec_valid_q && (rec_ue_q ? ueie_q : ceie_q);
    end
  end

  assign ecc_irq = irq_q;

  // ================================================================ eccinj, one per hart
  wire [ CRW_XLEN-1:0] inj_value[0:NUM_HARTS-1];
  wire [NUM_HARTS-1:0] inj_done;

  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_inj
      reg  [INJ_BIT_W-1:0] bit_a_q;
      reg  [INJ_BIT_W-1:0] bit_b_q;
      reg                  double_q;
      reg                  done_q;
      reg                  arm_q;
      reg  [ CRW_CW_W-1:0] flip_q;
      reg                  two_q;

      wire                 applied;
      wire [INJ_BIT_W-1:0] bit_a_d;
      wire [INJ_BIT_W-1:0] bit_b_d;
      wire                 double_d;
      wire                 a_inside;
      wire                 b_inside;
      wire [ CRW_CW_W-1:0] flip_d;

      // A write of the same cycle lands after the application.
      assign applied  = inj_used[h] && arm_q;
      assign bit_a_d  = wr_inj[h] ? req_wdata[h][CRW_ECCINJ_A_LO+:INJ_BIT_W] : bit_a_q;
      assign bit_b_d  = wr_inj[h] ? req_wdata[h][CRW_ECCINJ_B_LO+:INJ_BIT_W] : bit_b_q;
      assign double_d = wr_inj[h] ? req_wdata[h][CRW_ECCINJ_DOUBLE] : double_q;
      assign a_inside = bit_a_d < INJ_BIT_END;
      assign b_inside = bit_b_d < INJ_BIT_END;

      for (k = 0; k < CRW_CW_W; k = k + 1) begin : g_flip
        assign flip_d[k] = (bit_a_d == k) || (double_d && (bit_b_d == k));
      end

      always @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          bit_a_q  <= {INJ_BIT_W{1'b0}};
          bit_b_q  <= {INJ_BIT_W{1'b0}};
          double_q <= 1'b0;
          done_q   <= 1'b0;
          arm_q    <= 1'b0;
          flip_q   <= {{(CRW_CW_W - 1) {1'b0}}, 1'b1};
          two_q    <= 1'b0;
        end else begin
          bit_a_q  <= bit_a_d;
          bit_b_q  <= bit_b_d;
          double_q <= double_d;
          flip_q   <= flip_d;
          two_q    <= double_d && a_inside && b_inside && (bit_a_d != bit_b_d);
          if (wr_inj[h]) begin
            done_q <= 1'b0;
            arm_q  <= req_wdata[h][CRW_ECCINJ_ARM];
          end else if (applied) begin
            done_q <= 1'b1;
            arm_q  <= 1'b0;
          end
        end
      end

      assign inj_value[h] = {arm_q, inj_done[h], 13'd0, double_q, 2'b00, bit_b_q, 2'b00, bit_a_q};
      assign inj_armed[h] = arm_q;
      assign inj_done[h] = done_q;
      assign inj_double[h] = two_q;
      assign inj_flip[h*CRW_CW_W+:CRW_CW_W] = flip_q;
    end
  endgenerate

  // ================================================================ CSR response
  wire [CRW_XLEN-1:0] ctl_value;
  wire [CRW_XLEN-1:0] scrub_value;
  wire [CRW_XLEN-1:0] rec_value;
  wire [CRW_XLEN-1:0] addr_value;
  wire [CRW_XLEN-1:0] cnt_value;

  assign ctl_value   = {init_busy_q, 28'd0, ueie_q, ceie_q, scrub_en_q};
  assign scrub_value = {passes_q, interval_q};
  assign rec_value   = {17'd0, rec_syndrome_q, 3'd0, rec_agent_q, rec_ovf_q, rec_ue_q, rec_valid_q};
  assign addr_value  = {{(CRW_XLEN - ADDR_W - ADDR_LO) {1'b0}}, rec_addr_q, {ADDR_LO{1'b0}}};
  assign cnt_value   = {ue_count_q, ce_count_q};

  wire [NUM_HARTS-1:0] rsp_valid;
  wire [NUM_HARTS-1:0] rsp_error;
  wire [ CRW_XLEN-1:0] rsp_rdata [0:NUM_HARTS-1];

  generate
    for (h = 0; h < NUM_HARTS; h = h + 1) begin : g_rsp
      reg                rsp_valid_q;
      reg                rsp_error_q;
      reg [CRW_XLEN-1:0] rsp_rdata_q;
      reg [CRW_XLEN-1:0] read_value;

      always @(*) begin
        case (req_addr[h])
          CRW_CSR_ECCCTL:   read_value = ctl_value;
          CRW_CSR_ECCSCRUB: read_value = scrub_value;
          CRW_CSR_ECCREC:   read_value = rec_value;
          CRW_CSR_ECCADDR:  read_value = addr_value;
          CRW_CSR_ECCCNT:   read_value = cnt_value;
          CRW_CSR_ECCINJ:   read_value = inj_value[h];
          default:          read_value = {CRW_XLEN{1'b0}};
        endcase
      end

      always @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          rsp_valid_q <= 1'b0;
          rsp_error_q <= 1'b0;
          rsp_rdata_q <= {CRW_XLEN{1'b0}};
        end else begin
          rsp_valid_q <= req_valid[h];
          rsp_error_q <= req_valid[h] && !req_hit[h];
          rsp_rdata_q <= req_valid[h] ? read_value : {CRW_XLEN{1'b0}};
        end
      end

      assign rsp_valid[h] = rsp_valid_q;
      assign rsp_error[h] = rsp_error_q;
      assign rsp_rdata[h] = rsp_rdata_q;
    end
  endgenerate

  assign csr0_rsp_valid = rsp_valid[0];
  assign csr0_rsp_error = rsp_error[0];
  assign csr0_rsp_rdata = rsp_rdata[0];
  assign csr1_rsp_valid = rsp_valid[1];
  assign csr1_rsp_error = rsp_error[1];
  assign csr1_rsp_rdata = rsp_rdata[1];

endmodule
