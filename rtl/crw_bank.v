// ============================================================================
// crw_bank.v : Bank controller with SECDED, fill and write-back registers
// ============================================================================

module crw_bank (
    clk,
    rst_ni,
    req,
    op,
    lane,
    agent,
    row,
    freg,
    wsel,
    wo_data,
    wo_mask,
    wo_freg,
    wo_func,
    wo_row,
    wo_op,
    wo_rel,
    inj,
    inj_flip,
    inj_double,
    hold,
    frel,
    rdata,
    rue,
    fill_ue,
    scrub_req,
    scrub_row,
    scrub_ack,
    init_valid,
    init_row,
    err_ce,
    err_ue,
    err_syndrome,
    err_row,
    err_agent
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_ecc.vh"

  // verilog_format: off
  input  wire                                        clk;
  input  wire                                        rst_ni;

  // ---------------------------------------------------------------- grant
  input  wire                                        req;
  input  wire [CRW_BOP_W-1:0]                        op;
  input  wire [CRW_LANE_W-1:0]                       lane;
  input  wire [CRW_ERR_AGENT_W-1:0]                  agent;
  input  wire [CRW_ROW_W-1:0]                        row;
  input  wire [CRW_FREG_W-1:0]                       freg;
  input  wire [CRW_NUM_WSRC-1:0]                     wsel;

  // ---------------------------------------------------------------- write offers
  input  wire [CRW_NUM_WSRC*CRW_XLEN-1:0]            wo_data;
  input  wire [CRW_NUM_WSRC*CRW_WORD_BYTES-1:0]      wo_mask;
  // A hart source merges over one of its own two registers and the DMA
  // source over the DMA register, so only bit 0 of a hart's index is read.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [CRW_NUM_WSRC*CRW_FREG_W-1:0]          wo_freg;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [CRW_NUM_HARTS*CRW_AMO_FN_W-1:0]       wo_func;
  input  wire [CRW_NUM_WSRC*CRW_ROW_W-1:0]           wo_row;
  input  wire [CRW_NUM_WSRC*CRW_BOP_W-1:0]           wo_op;
  input  wire [CRW_NUM_WSRC*CRW_FREG_W-1:0]          wo_rel;

  // ---------------------------------------------------------------- injection
  input  wire                                        inj;
  input  wire [CRW_NUM_HARTS*CRW_CW_W-1:0]           inj_flip;
  input  wire [CRW_NUM_HARTS-1:0]                    inj_double;

  // ---------------------------------------------------------------- idle-cycle hold
  input  wire                                        hold;

  // ---------------------------------------------------------------- fill register release
  input  wire [CRW_NUM_FREGS-1:0]                    frel;

  // ---------------------------------------------------------------- returns
  output wire [CRW_XLEN-1:0]                         rdata;
  output wire                                        rue;
  output wire [CRW_NUM_FREGS-1:0]                    fill_ue;

  // ---------------------------------------------------------------- scrubber and initialization
  input  wire                                        scrub_req;
  input  wire [CRW_ROW_W-1:0]                        scrub_row;
  output wire                                        scrub_ack;
  input  wire                                        init_valid;
  input  wire [CRW_ROW_W-1:0]                        init_row;

  // ---------------------------------------------------------------- error event
  output wire                                        err_ce;
  output wire                                        err_ue;
  output wire [CRW_SYND_W-1:0]                       err_syndrome;
  output wire [CRW_ROW_W-1:0]                        err_row;
  output wire [CRW_ERR_AGENT_W-1:0]                  err_agent;
  // verilog_format: on

  localparam integer NF = CRW_NUM_FREGS;
  localparam integer NS = CRW_NUM_WSRC;
  localparam integer XW = CRW_XLEN;
  localparam integer CW = CRW_CW_W;
  localparam integer FW = CRW_FREG_W;

  integer                        k;
  integer                        s;

  // ---------------------------------------------------------------- state
  reg     [              NF-1:0] fill_valid_q;
  reg     [              NF-1:0] fill_ue_q;
  reg     [    NF*CRW_ROW_W-1:0] fill_row_q;
  reg     [           NF*XW-1:0] fill_data_q;

  reg                            wb_valid_q;
  reg     [       CRW_ROW_W-1:0] wb_row_q;
  reg     [              XW-1:0] wb_data_q;

  // ---------------------------------------------------------------- request decode
  wire                           agent_go = req & ~init_valid;
  wire                           is_read = (op == CRW_BOP_READ);
  wire                           is_fill = (op == CRW_BOP_FILL);
  wire                           is_amo = (op == CRW_BOP_AMO);

  // ==========================================================================
  // Offered codewords
  // ==========================================================================

  // Every source is merged and encoded from registers before the grant is
  // known. The grant only selects among the finished codewords.
  reg     [CRW_NUM_HARTS*XW-1:0] head_old;
  reg     [              NS-1:0] src_ue;
  reg     [              NS-1:0] src_poison;
  reg     [           NS*XW-1:0] src_merged;
  reg     [              NS-1:0] src_whole;
  reg     [              XW-1:0] old_word;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      if (s == CRW_WSRC_DMA) begin
        old_word  = fill_data_q[CRW_FREG_DMA*XW+:XW];
        src_ue[s] = fill_ue_q[CRW_FREG_DMA];
      end else if (wo_freg[s*FW]) begin
        old_word  = fill_data_q[((s/2)*2+1)*XW+:XW];
        src_ue[s] = fill_ue_q[(s/2)*2+1];
      end else begin
        old_word  = fill_data_q[((s/2)*2)*XW+:XW];
        src_ue[s] = fill_ue_q[(s/2)*2];
      end
      if (s == CRW_WSRC_H0_HEAD) begin
        head_old[0+:XW] = old_word;
      end
      if (s == CRW_WSRC_H1_HEAD) begin
        head_old[XW+:XW] = old_word;
      end
      for (k = 0; k < CRW_WORD_BYTES; k = k + 1) begin
        src_merged[s*XW+k*8+:8] = wo_mask[s*CRW_WORD_BYTES+k] ? wo_data[s*XW+k*8+:8] : old_word[k*8+:8];
      end
      src_whole[s]  = &wo_mask[s*CRW_WORD_BYTES+:CRW_WORD_BYTES];
      src_poison[s] = src_ue[s] & ~src_whole[s];
    end
  end

  // ---------------------------------------------------------------- merge encoders
  wire [NS*CRW_CHECK_W-1:0] src_check;

  genvar gs;
  generate
    for (gs = 0; gs < NS; gs = gs + 1) begin : g_src
      crw_ecc_enc u_enc (
          .data (src_merged[gs*XW+:XW]),
          .check(src_check[gs*CRW_CHECK_W+:CRW_CHECK_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- AMO ALUs of the head sources
  wire [         CRW_NUM_HARTS*XW-1:0] amo_result;
  wire [CRW_NUM_HARTS*CRW_CHECK_W-1:0] amo_check;

  genvar gh;
  generate
    for (gh = 0; gh < CRW_NUM_HARTS; gh = gh + 1) begin : g_alu
      localparam integer HEAD = (gh == 0) ? CRW_WSRC_H0_HEAD : CRW_WSRC_H1_HEAD;

      crw_amo_alu u_alu (
          .func     (wo_func[gh*CRW_AMO_FN_W+:CRW_AMO_FN_W]),
          .old_value(head_old[gh*XW+:XW]),
          .operand  (wo_data[HEAD*XW+:XW]),
          .result   (amo_result[gh*XW+:XW])
      );

      crw_ecc_enc u_enc (
          .data (amo_result[gh*XW+:XW]),
          .check(amo_check[gh*CRW_CHECK_W+:CRW_CHECK_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- operation of each source
  // The operation that a grant of each source will have is known from the
  // offer, so the write enable, the poison and the release of every source
  // are formed before the grant. Only a head source offers an AMO.
  reg [NS-1:0] src_amo;
  reg [NS-1:0] src_merge;
  reg [NS-1:0] src_we;
  reg [NS-1:0] src_bad;
  reg [NS-1:0] src_free;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      src_amo[s]   = (s == CRW_WSRC_H0_HEAD || s == CRW_WSRC_H1_HEAD) &&
                     (wo_op[s*CRW_BOP_W+:CRW_BOP_W] == CRW_BOP_AMO);
      src_merge[s] = wo_op[s*CRW_BOP_W+:CRW_BOP_W] == CRW_BOP_MERGE;
      src_we[s] = ~(src_amo[s] & src_ue[s]);
      src_bad[s] = src_merge[s] & src_poison[s];
      src_free[s] = src_merge[s] | src_amo[s];
    end
  end

  // ---------------------------------------------------------------- codeword of each source
  // The merged codeword of a source that offers an AMO is cleared before
  // the grant, and the AMO codeword of a head source is gated by its offer,
  // so the grant selects with one AND-OR and the ALU result enters at the
  // last OR.
  reg [           NS*CW-1:0] src_cw;
  reg [CRW_NUM_HARTS*CW-1:0] head_amo_cw;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      src_cw[s*CW+:CW] = {CW{~src_amo[s]}} &
                         {src_check[s*CRW_CHECK_W+:CRW_CHECK_W], src_merged[s*XW+:XW]};
    end
    head_amo_cw[0+:CW] = {CW{src_amo[CRW_WSRC_H0_HEAD]}} &
                         {amo_check[0+:CRW_CHECK_W], amo_result[0+:XW]};
    head_amo_cw[CW+:CW] = {CW{src_amo[CRW_WSRC_H1_HEAD]}} &
                          {amo_check[CRW_CHECK_W+:CRW_CHECK_W], amo_result[XW+:XW]};
  end

  // ---------------------------------------------------------------- granted codeword
  reg [CW-1:0] agent_cw;
  reg [XW-1:0] sel_old;
  reg          sel_ue;
  reg [CW-1:0] lane_flip;
  reg          lane_double;

  always @(*) begin
    agent_cw = {CW{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      agent_cw = agent_cw | ({CW{wsel[s]}} & src_cw[s*CW+:CW]);
    end
    agent_cw = agent_cw | ({CW{wsel[CRW_WSRC_H0_HEAD]}} & head_amo_cw[0+:CW]) |
               ({CW{wsel[CRW_WSRC_H1_HEAD]}} & head_amo_cw[CW+:CW]);

    // Only a head source offers an AMO, so the old value and its UE flag are
    // taken from the heads, which keeps the late second entries off them.
    sel_old = ({XW{wsel[CRW_WSRC_H0_HEAD]}} & head_old[0+:XW]) |
              ({XW{wsel[CRW_WSRC_H1_HEAD]}} & head_old[XW+:XW]);
    sel_ue  = (wsel[CRW_WSRC_H0_HEAD] & src_ue[CRW_WSRC_H0_HEAD]) |
              (wsel[CRW_WSRC_H1_HEAD] & src_ue[CRW_WSRC_H1_HEAD]);
    lane_flip = {CW{1'b0}};
    lane_double = 1'b0;
    for (k = 0; k < CRW_NUM_HARTS; k = k + 1) begin
      if (lane == k[CRW_LANE_W-1:0]) begin
        lane_flip   = inj_flip[k*CW+:CW];
        lane_double = inj_double[k];
      end
    end
  end

  // ==========================================================================
  // Macro access
  // ==========================================================================

  // Initialization takes the macro first, then the granted agent, then a
  // pending write-back, then a due scrub read. A second entry offered here
  // is granted late, so hold keeps the write-back and the scrub read out of
  // the cycle. A write source is selected only with a request of its own
  // operation, so the write terms are taken from wsel alone.
  // A merge into the entry after its fill can make the mask whole, and a
  // whole word is written clean even over an uncorrectable fill.
  wire                 poison = ~init_valid & (|(wsel & src_bad));
  wire                 agent_we = ~init_valid & (|(wsel & src_we));
  wire                 agent_re = agent_go & (is_read | is_fill);
  wire                 wb_we = wb_valid_q & ~req & ~init_valid & ~hold;
  wire                 scrub_re = scrub_req & ~req & ~wb_valid_q & ~init_valid & ~hold;

  wire                 ram_we = init_valid | agent_we | wb_we;
  wire                 ram_en = ram_we | agent_re | scrub_re;

  reg  [CRW_ROW_W-1:0] ram_addr;

  always @(*) begin
    if (init_valid) begin
      ram_addr = init_row;
    end else if (req) begin
      ram_addr = row;
    end else if (wb_valid_q) begin
      ram_addr = wb_row_q;
    end else begin
      ram_addr = scrub_row;
    end
  end

  // ---------------------------------------------------------------- write codeword
  // Injection is never applied over a poisoned word, whose syndrome could
  // then match a column and be corrected to the wrong data. Poison and
  // injection form one mask, so a single XOR follows the select.
  wire [CRW_CHECK_W-1:0] wb_check;
  wire                   inj_go = inj & agent_we & ~poison;

  crw_ecc_enc u_wb_enc (
      .data (wb_data_q),
      .check(wb_check)
  );

  wire [CW-1:0] write_mask = {{CRW_CHECK_W{poison}}, {XW{1'b0}}} ^ (lane_flip & {CW{inj_go}});
  reg  [CW-1:0] ram_wdata;
  wire [CW-1:0] ram_rdata;

  always @(*) begin
    if (init_valid) begin
      ram_wdata = {CW{1'b0}};
    end else if (req) begin
      ram_wdata = agent_cw ^ write_mask;
    end else begin
      ram_wdata = {wb_check, wb_data_q};
    end
  end

  // The copy registers take the word before injection. A selected source
  // comes with a request and never with an initialization, so the agent
  // word needs no gate of its own.
  wire [XW-1:0] write_data = agent_cw[XW-1:0] | ({XW{~req & ~init_valid}} & wb_data_q);

  crw_ram_4096x39 u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------- read pipeline
  reg                       read_q;
  reg                       fill_q;
  reg                       scrub_q;
  reg                       amo_q;
  reg [             FW-1:0] fill_freg_q;
  reg [      CRW_ROW_W-1:0] read_row_q;
  reg [CRW_ERR_AGENT_W-1:0] read_agent_q;
  reg [             XW-1:0] amo_old_q;
  reg                       amo_ue_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      fill_q  <= 1'b0;
      scrub_q <= 1'b0;
      amo_q   <= 1'b0;
    end else begin
      read_q  <= agent_re & is_read;
      fill_q  <= agent_re & is_fill;
      scrub_q <= scrub_re;
      amo_q   <= agent_go & is_amo;
    end
  end

  always @(posedge clk) begin
    if (agent_re | scrub_re) begin
      read_row_q   <= ram_addr;
      read_agent_q <= scrub_re ? CRW_ERR_SCRUB : agent;
      fill_freg_q  <= freg;
    end
    if (agent_go & is_amo) begin
      amo_old_q <= sel_old;
      amo_ue_q  <= sel_ue;
    end
  end

  // ==========================================================================
  // Writes seen by the copy registers
  // ==========================================================================

  // The row of every source is compared with every copy register before
  // the grant, and those of an initialization or write-back write come from
  // registers, so the grant reaches the copy registers through one AND-OR
  // and not through the row select and a compare.
  wire                 quiet_we = init_valid | (wb_valid_q & ~req & ~hold);
  wire [CRW_ROW_W-1:0] quiet_row = init_valid ? init_row : wb_row_q;

  // The copy registers track the written word before injection. Only a
  // two-bit flip makes it uncorrectable, and only an agent write can leave
  // a UE, so this flag is used only together with a write of a source.
  wire                 agent_ue = (|(wsel & src_bad)) | (inj & lane_double);

  // ---------------------------------------------------------------- row hits
  reg  [       NF-1:0] follow_quiet;
  reg  [    NS*NF-1:0] src_follow;
  reg  [       NS-1:0] src_read_row;
  reg  [       NS-1:0] src_wb_row;
  reg  [       NF-1:0] follow_agent;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      for (k = 0; k < NF; k = k + 1) begin
        src_follow[s*NF+k] = ~init_valid & src_we[s] & fill_valid_q[k] &
                             (wo_row[s*CRW_ROW_W+:CRW_ROW_W] == fill_row_q[k*CRW_ROW_W+:CRW_ROW_W]);
      end
      src_read_row[s] = ~init_valid & src_we[s] & (wo_row[s*CRW_ROW_W+:CRW_ROW_W] == read_row_q);
      src_wb_row[s]   = ~init_valid & src_we[s] & (wo_row[s*CRW_ROW_W+:CRW_ROW_W] == wb_row_q);
    end
    for (k = 0; k < NF; k = k + 1) begin
      follow_quiet[k] = fill_valid_q[k] & quiet_we & (quiet_row == fill_row_q[k*CRW_ROW_W+:CRW_ROW_W]);
      follow_agent[k] = 1'b0;
      for (s = 0; s < NS; s = s + 1) begin
        follow_agent[k] = follow_agent[k] | (wsel[s] & src_follow[s*NF+k]);
      end
    end
  end

  wire                  read_row_quiet = quiet_we & (quiet_row == read_row_q);
  wire                  read_row_agent = |(wsel & src_read_row);
  wire                  wb_row_quiet = quiet_we & (~init_valid | (init_row == wb_row_q));
  wire                  wb_row_agent = |(wsel & src_wb_row);

  // ---------------------------------------------------------------- decoder
  // Only the decoder and the register muxes may follow the macro output.
  wire [        XW-1:0] read_data;
  wire                  read_ce;
  wire                  read_ue;
  wire [CRW_SYND_W-1:0] read_syndrome;

  crw_ecc_dec u_dec (
      .codeword(ram_rdata),
      .data    (read_data),
      .ce      (read_ce),
      .ue      (read_ue),
      .syndrome(read_syndrome)
  );

  wire                       read_any = read_q | fill_q | scrub_q;
  wire                       read_row_written = read_row_quiet | read_row_agent;

  // ---------------------------------------------------------------- output register and error event
  reg                        rue_q;
  reg                        err_ce_q;
  reg                        err_ue_q;
  reg  [             XW-1:0] rdata_q;
  reg  [     CRW_SYND_W-1:0] err_syndrome_q;
  reg  [      CRW_ROW_W-1:0] err_row_q;
  reg  [CRW_ERR_AGENT_W-1:0] err_agent_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rue_q    <= 1'b0;
      err_ce_q <= 1'b0;
      err_ue_q <= 1'b0;
    end else begin
      if (read_q) begin
        rue_q <= read_ue;
      end else if (amo_q) begin
        rue_q <= amo_ue_q;
      end
      err_ce_q <= read_any & read_ce;
      err_ue_q <= read_any & read_ue;
    end
  end

  always @(posedge clk) begin
    if (read_q) begin
      rdata_q <= read_data;
    end else if (amo_q) begin
      rdata_q <= amo_old_q;
    end
    if (read_any) begin
      err_syndrome_q <= read_syndrome;
      err_row_q      <= read_row_q;
      err_agent_q    <= read_agent_q;
    end
  end

  // ---------------------------------------------------------------- fill registers
  // A fill is loaded one cycle after its read. A macro write to the same row
  // in that cycle is newer than the read data and is taken instead. A release
  // clears the register and wins over the load of a FILL granted in the cycle
  // before, whose owner has given the register up.
  reg [NF-1:0] fill_load;
  reg [NF-1:0] fill_follow;
  reg [NF-1:0] fill_ue_next;
  reg [NF-1:0] fill_valid_d;
  reg [NF-1:0] fill_ue_d;

  always @(*) begin
    for (k = 0; k < NF; k = k + 1) begin
      fill_load[k]   = fill_q & (fill_freg_q == k[FW-1:0]);
      fill_follow[k] = follow_quiet[k] | follow_agent[k];
      if (fill_load[k]) begin
        fill_ue_next[k] = read_row_agent ? agent_ue : (~read_row_quiet & read_ue);
      end else if (follow_agent[k]) begin
        fill_ue_next[k] = agent_ue;
      end else if (follow_quiet[k]) begin
        fill_ue_next[k] = 1'b0;
      end else begin
        fill_ue_next[k] = fill_ue_q[k];
      end
    end
  end

  // A MERGE or AMO frees the register named by freg. The register each
  // source would free is compared before the grant, so the release by a
  // grant is one AND-OR of wsel.
  reg [NS*NF-1:0] src_release;
  reg [   NF-1:0] grant_release;

  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      for (k = 0; k < NF; k = k + 1) begin
        src_release[s*NF+k] = ~init_valid & src_free[s] & (wo_rel[s*FW+:FW] == k[FW-1:0]);
      end
    end
    for (k = 0; k < NF; k = k + 1) begin
      grant_release[k] = 1'b0;
      for (s = 0; s < NS; s = s + 1) begin
        grant_release[k] = grant_release[k] | (wsel[s] & src_release[s*NF+k]);
      end
      fill_valid_d[k] = ~frel[k] & ~grant_release[k] & (fill_load[k] | fill_valid_q[k]);
      fill_ue_d[k]    = ~frel[k] & ~grant_release[k] & fill_ue_next[k];
    end
  end

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= {NF{1'b0}};
      fill_ue_q    <= {NF{1'b0}};
    end else begin
      fill_valid_q <= fill_valid_d;
      fill_ue_q    <= fill_ue_d;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < NF; k = k + 1) begin
      if (fill_load[k]) begin
        fill_row_q[k*CRW_ROW_W+:CRW_ROW_W] <= read_row_q;
      end
      if (fill_load[k] & ~read_row_written) begin
        fill_data_q[k*XW+:XW] <= read_data;
      end else if (fill_load[k] | fill_follow[k]) begin
        fill_data_q[k*XW+:XW] <= write_data;
      end
    end
  end

  // ---------------------------------------------------------------- write-back register
  // A write to its row makes the copy stale, and that write stores a fresh
  // codeword anyway, so the register is emptied rather than updated.
  wire wb_load = read_any & read_ce & ~wb_valid_q & ~read_row_written;
  wire wb_kill = wb_valid_q & (wb_row_quiet | wb_row_agent);

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else if (wb_load) begin
      wb_valid_q <= 1'b1;
    end else if (wb_kill) begin
      wb_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wb_load) begin
      wb_row_q  <= read_row_q;
      wb_data_q <= read_data;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign rdata        = rdata_q;
  assign rue          = rue_q;
  assign fill_ue      = fill_ue_q;
  assign scrub_ack    = scrub_re;
  assign err_ce       = err_ce_q;
  assign err_ue       = err_ue_q;
  assign err_syndrome = err_syndrome_q;
  assign err_row      = err_row_q;
  assign err_agent    = err_agent_q;

endmodule
