// ============================================================================
// crw_top.v : Crowthorne load-store unit and data TCM
// ============================================================================

module crw_top (
    clk,
    rst_ni,
    h0_req_valid,
    h0_req_ready,
    h0_req_op,
    h0_req_tag,
    h0_req_addr,
    h0_req_priv,
    h0_req_aq,
    h0_req_rl,
    h0_req_pred,
    h0_req_succ,
    h0_sd_valid,
    h0_sd_tag,
    h0_sd_data,
    h0_cmt_valid,
    h0_cmt_tag,
    h0_sq_valid,
    h0_sq_from,
    h0_rsp_valid,
    h0_rsp_tag,
    h0_rsp_data,
    h0_rsp_fault,
    h0_rsp_cause,
    h0_csr_req_valid,
    h0_csr_req_ready,
    h0_csr_req_write,
    h0_csr_req_addr,
    h0_csr_req_wdata,
    h0_csr_rsp_valid,
    h0_csr_rsp_rdata,
    h0_csr_rsp_error,
    h1_req_valid,
    h1_req_ready,
    h1_req_op,
    h1_req_tag,
    h1_req_addr,
    h1_req_priv,
    h1_req_aq,
    h1_req_rl,
    h1_req_pred,
    h1_req_succ,
    h1_sd_valid,
    h1_sd_tag,
    h1_sd_data,
    h1_cmt_valid,
    h1_cmt_tag,
    h1_sq_valid,
    h1_sq_from,
    h1_rsp_valid,
    h1_rsp_tag,
    h1_rsp_data,
    h1_rsp_fault,
    h1_rsp_cause,
    h1_csr_req_valid,
    h1_csr_req_ready,
    h1_csr_req_write,
    h1_csr_req_addr,
    h1_csr_req_wdata,
    h1_csr_rsp_valid,
    h1_csr_rsp_rdata,
    h1_csr_rsp_error,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    ecc_irq
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_axi.vh"
  `include "crw_csr.vh"
  `include "crw_ecc.vh"

  parameter integer AXI_ID_W = 4;

  // verilog_format: off
  input  wire                       clk;
  input  wire                       rst_ni;

  // ---------------------------------------------------------------- hart 0 request
  input  wire                       h0_req_valid;
  output wire                       h0_req_ready;
  input  wire [CRW_OP_W-1:0]        h0_req_op;
  input  wire [CRW_TAG_W-1:0]       h0_req_tag;
  input  wire [CRW_XLEN-1:0]        h0_req_addr;
  input  wire                       h0_req_priv;
  input  wire                       h0_req_aq;
  input  wire                       h0_req_rl;
  input  wire [CRW_FENCE_SET_W-1:0] h0_req_pred;
  input  wire [CRW_FENCE_SET_W-1:0] h0_req_succ;

  // ---------------------------------------------------------------- hart 0 store data, commit, squash
  input  wire                       h0_sd_valid;
  input  wire [CRW_TAG_W-1:0]       h0_sd_tag;
  input  wire [CRW_XLEN-1:0]        h0_sd_data;
  input  wire                       h0_cmt_valid;
  input  wire [CRW_TAG_W-1:0]       h0_cmt_tag;
  input  wire                       h0_sq_valid;
  input  wire [CRW_TAG_W-1:0]       h0_sq_from;

  // ---------------------------------------------------------------- hart 0 response
  output wire                       h0_rsp_valid;
  output wire [CRW_TAG_W-1:0]       h0_rsp_tag;
  output wire [CRW_XLEN-1:0]        h0_rsp_data;
  output wire                       h0_rsp_fault;
  output wire [CRW_CAUSE_W-1:0]     h0_rsp_cause;

  // ---------------------------------------------------------------- hart 0 PMP CSR
  input  wire                       h0_csr_req_valid;
  output wire                       h0_csr_req_ready;
  input  wire                       h0_csr_req_write;
  input  wire [CRW_CSR_ADDR_W-1:0]  h0_csr_req_addr;
  input  wire [CRW_XLEN-1:0]        h0_csr_req_wdata;
  output wire                       h0_csr_rsp_valid;
  output wire [CRW_XLEN-1:0]        h0_csr_rsp_rdata;
  output wire                       h0_csr_rsp_error;

  // ---------------------------------------------------------------- hart 1 request
  input  wire                       h1_req_valid;
  output wire                       h1_req_ready;
  input  wire [CRW_OP_W-1:0]        h1_req_op;
  input  wire [CRW_TAG_W-1:0]       h1_req_tag;
  input  wire [CRW_XLEN-1:0]        h1_req_addr;
  input  wire                       h1_req_priv;
  input  wire                       h1_req_aq;
  input  wire                       h1_req_rl;
  input  wire [CRW_FENCE_SET_W-1:0] h1_req_pred;
  input  wire [CRW_FENCE_SET_W-1:0] h1_req_succ;

  // ---------------------------------------------------------------- hart 1 store data, commit, squash
  input  wire                       h1_sd_valid;
  input  wire [CRW_TAG_W-1:0]       h1_sd_tag;
  input  wire [CRW_XLEN-1:0]        h1_sd_data;
  input  wire                       h1_cmt_valid;
  input  wire [CRW_TAG_W-1:0]       h1_cmt_tag;
  input  wire                       h1_sq_valid;
  input  wire [CRW_TAG_W-1:0]       h1_sq_from;

  // ---------------------------------------------------------------- hart 1 response
  output wire                       h1_rsp_valid;
  output wire [CRW_TAG_W-1:0]       h1_rsp_tag;
  output wire [CRW_XLEN-1:0]        h1_rsp_data;
  output wire                       h1_rsp_fault;
  output wire [CRW_CAUSE_W-1:0]     h1_rsp_cause;

  // ---------------------------------------------------------------- hart 1 PMP CSR
  input  wire                       h1_csr_req_valid;
  output wire                       h1_csr_req_ready;
  input  wire                       h1_csr_req_write;
  input  wire [CRW_CSR_ADDR_W-1:0]  h1_csr_req_addr;
  input  wire [CRW_XLEN-1:0]        h1_csr_req_wdata;
  output wire                       h1_csr_rsp_valid;
  output wire [CRW_XLEN-1:0]        h1_csr_rsp_rdata;
  output wire                       h1_csr_rsp_error;

  // ---------------------------------------------------------------- AXI4 write address
  input  wire [AXI_ID_W-1:0]        s_axi_awid;
  input  wire [CRW_AXI_AW-1:0]      s_axi_awaddr;
  input  wire [CRW_AXI_LEN_W-1:0]   s_axi_awlen;
  input  wire [CRW_AXI_SIZE_W-1:0]  s_axi_awsize;
  input  wire [CRW_AXI_BURST_W-1:0] s_axi_awburst;
  input  wire                       s_axi_awlock;
  input  wire [CRW_AXI_CACHE_W-1:0] s_axi_awcache;
  input  wire [CRW_AXI_PROT_W-1:0]  s_axi_awprot;
  input  wire                       s_axi_awvalid;
  output wire                       s_axi_awready;

  // ---------------------------------------------------------------- AXI4 write data
  input  wire [CRW_AXI_DW-1:0]      s_axi_wdata;
  input  wire [CRW_AXI_STRB_W-1:0]  s_axi_wstrb;
  input  wire                       s_axi_wlast;
  input  wire                       s_axi_wvalid;
  output wire                       s_axi_wready;

  // ---------------------------------------------------------------- AXI4 write response
  output wire [AXI_ID_W-1:0]        s_axi_bid;
  output wire [CRW_AXI_RESP_W-1:0]  s_axi_bresp;
  output wire                       s_axi_bvalid;
  input  wire                       s_axi_bready;

  // ---------------------------------------------------------------- AXI4 read address
  input  wire [AXI_ID_W-1:0]        s_axi_arid;
  input  wire [CRW_AXI_AW-1:0]      s_axi_araddr;
  input  wire [CRW_AXI_LEN_W-1:0]   s_axi_arlen;
  input  wire [CRW_AXI_SIZE_W-1:0]  s_axi_arsize;
  input  wire [CRW_AXI_BURST_W-1:0] s_axi_arburst;
  input  wire                       s_axi_arlock;
  input  wire [CRW_AXI_CACHE_W-1:0] s_axi_arcache;
  input  wire [CRW_AXI_PROT_W-1:0]  s_axi_arprot;
  input  wire                       s_axi_arvalid;
  output wire                       s_axi_arready;

  // ---------------------------------------------------------------- AXI4 read data
  output wire [AXI_ID_W-1:0]        s_axi_rid;
  output wire [CRW_AXI_DW-1:0]      s_axi_rdata;
  output wire [CRW_AXI_RESP_W-1:0]  s_axi_rresp;
  output wire                       s_axi_rlast;
  output wire                       s_axi_rvalid;
  input  wire                       s_axi_rready;

  // ---------------------------------------------------------------- ECC interrupt
  output wire                       ecc_irq;
  // verilog_format: on

  // ---------------------------------------------------------------- reset
  wire rst_sync_n;

  crw_rst_sync u_rst_sync (
      .clk   (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // ---------------------------------------------------------------- port gating
  // Every handshake output and every incoming valid is gated with the
  // synchronized reset only. The raw reset can fall anywhere in a cycle, and
  // through a valid it would move the SRAM inputs inside their setup window.
  // The gate also keeps ready low while the units are in reset, because an
  // empty queue in reset would otherwise signal ready.
  wire port_open;

  assign port_open = rst_sync_n;

  // ---------------------------------------------------------------- load and store lanes
  wire [                          CRW_NUM_HARTS*2-1:0] ld_valid;
  wire [              CRW_NUM_HARTS*2*CRW_WADDR_W-1:0] ld_waddr;
  wire [                          CRW_NUM_HARTS*2-1:0] ld_gnt;
  wire [                 CRW_NUM_HARTS*2*CRW_XLEN-1:0] ld_rdata;
  wire [                          CRW_NUM_HARTS*2-1:0] st_valid;
  wire [                            CRW_NUM_HARTS-1:0] st_atom;
  wire [               CRW_NUM_HARTS*CRW_DWADDR_W-1:0] st_dwaddr;
  wire [                 CRW_NUM_HARTS*2*CRW_XLEN-1:0] st_wdata;
  wire [               CRW_NUM_HARTS*CRW_DW_BYTES-1:0] st_wmask;
  wire [                 CRW_NUM_HARTS*CRW_KIND_W-1:0] st_kind;
  wire [               CRW_NUM_HARTS*CRW_AMO_FN_W-1:0] st_func;
  wire [                            CRW_NUM_HARTS-1:0] st_full;
  wire [                          CRW_NUM_HARTS*2-1:0] st_gnt;
  wire [                            CRW_NUM_HARTS-1:0] st_held;
  wire [                          CRW_NUM_HARTS*2-1:0] st_fill;
  wire [                          CRW_NUM_HARTS*2-1:0] st_ripe;
  wire [                          CRW_NUM_HARTS*2-1:0] st_freg;
  wire [                          CRW_NUM_HARTS*2-1:0] st_wo_freg;
  wire [                          CRW_NUM_HARTS*2-1:0] st_fwait;
  wire [            CRW_NUM_HARTS*CRW_NUM_BANKS*2-1:0] st_frel;
  wire [                          CRW_NUM_HARTS*2-1:0] st_fgnt;

  // ---------------------------------------------------------------- second entries
  wire [                          CRW_NUM_HARTS*2-1:0] nx_valid;
  wire [               CRW_NUM_HARTS*CRW_DWADDR_W-1:0] nx_dwaddr;
  wire [                 CRW_NUM_HARTS*2*CRW_XLEN-1:0] nx_wdata;
  wire [               CRW_NUM_HARTS*CRW_DW_BYTES-1:0] nx_wmask;
  wire [                          CRW_NUM_HARTS*2-1:0] nx_fill;
  wire [                          CRW_NUM_HARTS*2-1:0] nx_freg;
  wire [                          CRW_NUM_HARTS*2-1:0] nx_gnt;
  wire [                   CRW_NUM_HARTS*CRW_XLEN-1:0] st_rdata;
  wire [                          CRW_NUM_HARTS*2-1:0] ld_rue;
  wire [                            CRW_NUM_HARTS-1:0] st_rue;

  // ---------------------------------------------------------------- fill-ahead candidates
  wire [             CRW_NUM_HARTS*CRW_PF_DEPTH*2-1:0] pf_valid;
  wire [  CRW_NUM_HARTS*CRW_PF_DEPTH*CRW_DWADDR_W-1:0] pf_dwaddr;
  wire [             CRW_NUM_HARTS*CRW_PF_DEPTH*2-1:0] pf_freg;
  wire [             CRW_NUM_HARTS*CRW_PF_DEPTH*2-1:0] pf_gnt;

  // The harts pipeline their own grants, so the return valids of the load and
  // store lanes feed only the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                          CRW_NUM_HARTS*2-1:0] ld_rvalid;
  wire [                            CRW_NUM_HARTS-1:0] st_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------- DMA lane
  wire [                             CRW_DW_WORDS-1:0] dma_valid;
  wire                                               dma_we;
  wire [                             CRW_DWADDR_W-1:0] dma_dwaddr;
  wire [                               2*CRW_XLEN-1:0] dma_wdata;
  wire [                             CRW_DW_BYTES-1:0] dma_wstrb;
  wire [                             CRW_DW_WORDS-1:0] dma_gnt;
  wire [                             CRW_DW_WORDS-1:0] dma_rvalid;
  wire [                               2*CRW_XLEN-1:0] dma_rdata;
  wire [                             CRW_DW_WORDS-1:0] dma_rue;
  wire [                             CRW_DW_WORDS-1:0] dma_poison;

  // ---------------------------------------------------------------- reservations and guards
  wire [                            CRW_NUM_HARTS-1:0] sc_ok;
  wire [                            CRW_NUM_HARTS-1:0] guard_valid;
  wire [               CRW_NUM_HARTS*CRW_DWADDR_W-1:0] guard_dwaddr;
  wire [                            CRW_NUM_HARTS-1:0] lr_gnt;
  wire [                            CRW_NUM_HARTS-1:0] sc_gnt;
  wire [                           CRW_NUM_AGENTS-1:0] wr_valid;
  wire [              CRW_NUM_AGENTS*CRW_DWADDR_W-1:0] wr_dwaddr;
  wire [                           CRW_NUM_AGENTS-1:0] wr_gnt;
  wire [                           CRW_NUM_AGENTS-1:0] wr_last;
  wire [                            CRW_NUM_HARTS-1:0] wr2_gnt;
  wire [               CRW_NUM_HARTS*CRW_DWADDR_W-1:0] wr2_dwaddr;
  wire [                            CRW_NUM_HARTS-1:0] lr_ue;

  // ---------------------------------------------------------------- bank ports
  wire [                            CRW_NUM_BANKS-1:0] bank_req;
  wire [                  CRW_NUM_BANKS*CRW_BOP_W-1:0] bank_op;
  wire [                 CRW_NUM_BANKS*CRW_LANE_W-1:0] bank_lane;
  wire [            CRW_NUM_BANKS*CRW_ERR_AGENT_W-1:0] bank_agent;
  wire [                  CRW_NUM_BANKS*CRW_ROW_W-1:0] bank_row;
  wire [                 CRW_NUM_BANKS*CRW_FREG_W-1:0] bank_freg;
  wire [               CRW_NUM_BANKS*CRW_NUM_WSRC-1:0] bank_wsel;
  wire [      CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_XLEN-1:0] bank_wo_data;
  wire [CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_WORD_BYTES-1:0] bank_wo_mask;
  wire [    CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_FREG_W-1:0] bank_wo_freg;
  wire [ CRW_NUM_BANKS*CRW_NUM_HARTS*CRW_AMO_FN_W-1:0] bank_wo_func;
  wire [     CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_ROW_W-1:0] bank_wo_row;
  wire [     CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_BOP_W-1:0] bank_wo_op;
  wire [    CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_FREG_W-1:0] bank_wo_rel;
  wire [                            CRW_NUM_BANKS-1:0] bank_inj;
  wire [                            CRW_NUM_BANKS-1:0] bank_hold;
  wire [              CRW_NUM_BANKS*CRW_NUM_FREGS-1:0] bank_frel;
  wire [                   CRW_NUM_BANKS*CRW_XLEN-1:0] bank_rdata;
  wire [                            CRW_NUM_BANKS-1:0] bank_rue;
  wire [              CRW_NUM_BANKS*CRW_NUM_FREGS-1:0] bank_fill_ue;

  // ---------------------------------------------------------------- error correction
  wire [                            CRW_NUM_BANKS-1:0] err_ce;
  wire [                            CRW_NUM_BANKS-1:0] err_ue;
  wire [                 CRW_NUM_BANKS*CRW_SYND_W-1:0] err_syndrome;
  wire [                  CRW_NUM_BANKS*CRW_ROW_W-1:0] err_row;
  wire [            CRW_NUM_BANKS*CRW_ERR_AGENT_W-1:0] err_agent;
  wire [                            CRW_NUM_BANKS-1:0] scrub_req;
  wire [                  CRW_NUM_BANKS*CRW_ROW_W-1:0] scrub_row;
  wire [                            CRW_NUM_BANKS-1:0] scrub_ack;
  wire                                               init_busy;
  wire [                                CRW_ROW_W-1:0] init_row;
  wire [                            CRW_NUM_HARTS-1:0] inj_armed;
  wire [                   CRW_NUM_HARTS*CRW_CW_W-1:0] inj_flip;
  wire [                            CRW_NUM_HARTS-1:0] inj_double;
  wire [                            CRW_NUM_HARTS-1:0] inj_used;

  // ---------------------------------------------------------------- unit ready and valid
  wire                                               hart0_req_ready;
  wire                                               hart0_rsp_valid;
  wire                                               hart0_csr_req_ready;
  wire                                               hart0_csr_rsp_valid;
  wire                                               hart1_req_ready;
  wire                                               hart1_rsp_valid;
  wire                                               hart1_csr_req_ready;
  wire                                               hart1_csr_rsp_valid;
  wire                                               axs_awready;
  wire                                               axs_wready;
  wire                                               axs_bvalid;
  wire                                               axs_arready;
  wire                                               axs_rvalid;

  // ---------------------------------------------------------------- CSR split
  // Numbers in the ECC block go to crw_ecc, every other number to the hart's
  // PMP. Each side answers only its own requests, one cycle later.
  wire                                               hart0_csr_ecc;
  wire                                               hart1_csr_ecc;
  wire [                                 CRW_XLEN-1:0] hart0_csr_rsp_rdata;
  wire [                                 CRW_XLEN-1:0] hart1_csr_rsp_rdata;
  wire                                               hart0_csr_rsp_error;
  wire                                               hart1_csr_rsp_error;
  wire                                               ecc0_rsp_valid;
  wire                                               ecc1_rsp_valid;
  wire [                                 CRW_XLEN-1:0] ecc0_rsp_rdata;
  wire [                                 CRW_XLEN-1:0] ecc1_rsp_rdata;
  wire                                               ecc0_rsp_error;
  wire                                               ecc1_rsp_error;

  assign hart0_csr_ecc = h0_csr_req_addr[CRW_CSR_ADDR_W-1-:CRW_CSR_BLOCK_W] == CRW_CSR_ECC_BLOCK;
  assign hart1_csr_ecc = h1_csr_req_addr[CRW_CSR_ADDR_W-1-:CRW_CSR_BLOCK_W] == CRW_CSR_ECC_BLOCK;

  // ---------------------------------------------------------------- harts
  crw_hart u_hart0 (
      .clk          (clk),
      .rst_ni       (rst_sync_n),
      .req_valid    (h0_req_valid & port_open),
      .req_ready    (hart0_req_ready),
      .req_op       (h0_req_op),
      .req_tag      (h0_req_tag),
      .req_addr     (h0_req_addr),
      .req_priv     (h0_req_priv),
      .req_aq       (h0_req_aq),
      .req_rl       (h0_req_rl),
      .req_pred     (h0_req_pred),
      .req_succ     (h0_req_succ),
      .sd_valid     (h0_sd_valid & port_open),
      .sd_tag       (h0_sd_tag),
      .sd_data      (h0_sd_data),
      .cmt_valid    (h0_cmt_valid & port_open),
      .cmt_tag      (h0_cmt_tag),
      .sq_valid     (h0_sq_valid & port_open),
      .sq_from      (h0_sq_from),
      .rsp_valid    (hart0_rsp_valid),
      .rsp_tag      (h0_rsp_tag),
      .rsp_data     (h0_rsp_data),
      .rsp_fault    (h0_rsp_fault),
      .rsp_cause    (h0_rsp_cause),
      .csr_req_valid(h0_csr_req_valid & port_open & ~hart0_csr_ecc),
      .csr_req_ready(hart0_csr_req_ready),
      .csr_req_write(h0_csr_req_write),
      .csr_req_addr (h0_csr_req_addr),
      .csr_req_wdata(h0_csr_req_wdata),
      .csr_rsp_valid(hart0_csr_rsp_valid),
      .csr_rsp_rdata(hart0_csr_rsp_rdata),
      .csr_rsp_error(hart0_csr_rsp_error),
      .ld_valid_is  (ld_valid[0*2+:2]),
      .ld_waddr_is  (ld_waddr[0*2*CRW_WADDR_W+:2*CRW_WADDR_W]),
      .ld_gnt_is    (ld_gnt[0*2+:2]),
      .ld_rdata_wb  (ld_rdata[0*2*CRW_XLEN+:2*CRW_XLEN]),
      .ld_rue_wb    (ld_rue[0*2+:2]),
      .st_valid_is  (st_valid[0*2+:2]),
      .st_atom_is   (st_atom[0]),
      .st_dwaddr_is (st_dwaddr[0*CRW_DWADDR_W+:CRW_DWADDR_W]),
      .st_wdata_is  (st_wdata[0*2*CRW_XLEN+:2*CRW_XLEN]),
      .st_wmask_is  (st_wmask[0*CRW_DW_BYTES+:CRW_DW_BYTES]),
      .st_kind_is   (st_kind[0*CRW_KIND_W+:CRW_KIND_W]),
      .st_func_is   (st_func[0*CRW_AMO_FN_W+:CRW_AMO_FN_W]),
      .st_full      (st_full[0]),
      .st_fill_is   (st_fill[0*2+:2]),
      .st_ripe_is   (st_ripe[0*2+:2]),
      .st_freg_is   (st_freg[0*2+:2]),
      .st_wo_freg_is(st_wo_freg[0*2+:2]),
      .st_fwait_is  (st_fwait[0*2+:2]),
      .st_frel_is   (st_frel[0*CRW_NUM_BANKS*2+:CRW_NUM_BANKS*2]),
      .st_gnt_is    (st_gnt[0*2+:2]),
      .st_fgnt_is   (st_fgnt[0*2+:2]),
      .st_held_is   (st_held[0]),
      .sc_ok_is     (sc_ok[0]),
      .st_rdata_wb  (st_rdata[0*CRW_XLEN+:CRW_XLEN]),
      .st_rue_wb    (st_rue[0]),
      .nx_valid_is  (nx_valid[0*2+:2]),
      .nx_dwaddr_is (nx_dwaddr[0*CRW_DWADDR_W+:CRW_DWADDR_W]),
      .nx_wdata_is  (nx_wdata[0*2*CRW_XLEN+:2*CRW_XLEN]),
      .nx_wmask_is  (nx_wmask[0*CRW_DW_BYTES+:CRW_DW_BYTES]),
      .nx_fill_is   (nx_fill[0*2+:2]),
      .nx_freg_is   (nx_freg[0*2+:2]),
      .nx_gnt_is    (nx_gnt[0*2+:2]),
      .pf_valid_is  (pf_valid[0*CRW_PF_DEPTH*2+:CRW_PF_DEPTH*2]),
      .pf_dwaddr_is (pf_dwaddr[0*CRW_PF_DEPTH*CRW_DWADDR_W+:CRW_PF_DEPTH*CRW_DWADDR_W]),
      .pf_freg_is   (pf_freg[0*CRW_PF_DEPTH*2+:CRW_PF_DEPTH*2]),
      .pf_gnt_is    (pf_gnt[0*CRW_PF_DEPTH*2+:CRW_PF_DEPTH*2])
  );

  crw_hart u_hart1 (
      .clk          (clk),
      .rst_ni       (rst_sync_n),
      .req_valid    (h1_req_valid & port_open),
      .req_ready    (hart1_req_ready),
      .req_op       (h1_req_op),
      .req_tag      (h1_req_tag),
      .req_addr     (h1_req_addr),
      .req_priv     (h1_req_priv),
      .req_aq       (h1_req_aq),
      .req_rl       (h1_req_rl),
      .req_pred     (h1_req_pred),
      .req_succ     (h1_req_succ),
      .sd_valid     (h1_sd_valid & port_open),
      .sd_tag       (h1_sd_tag),
      .sd_data      (h1_sd_data),
      .cmt_valid    (h1_cmt_valid & port_open),
      .cmt_tag      (h1_cmt_tag),
      .sq_valid     (h1_sq_valid & port_open),
      .sq_from      (h1_sq_from),
      .rsp_valid    (hart1_rsp_valid),
      .rsp_tag      (h1_rsp_tag),
      .rsp_data     (h1_rsp_data),
      .rsp_fault    (h1_rsp_fault),
      .rsp_cause    (h1_rsp_cause),
      .csr_req_valid(h1_csr_req_valid & port_open & ~hart1_csr_ecc),
      .csr_req_ready(hart1_csr_req_ready),
      .csr_req_write(h1_csr_req_write),
      .csr_req_addr (h1_csr_req_addr),
      .csr_req_wdata(h1_csr_req_wdata),
      .csr_rsp_valid(hart1_csr_rsp_valid),
      .csr_rsp_rdata(hart1_csr_rsp_rdata),
      .csr_rsp_error(hart1_csr_rsp_error),
      .ld_valid_is  (ld_valid[1*2+:2]),
      .ld_waddr_is  (ld_waddr[1*2*CRW_WADDR_W+:2*CRW_WADDR_W]),
      .ld_gnt_is    (ld_gnt[1*2+:2]),
      .ld_rdata_wb  (ld_rdata[1*2*CRW_XLEN+:2*CRW_XLEN]),
      .ld_rue_wb    (ld_rue[1*2+:2]),
      .st_valid_is  (st_valid[1*2+:2]),
      .st_atom_is   (st_atom[1]),
      .st_dwaddr_is (st_dwaddr[1*CRW_DWADDR_W+:CRW_DWADDR_W]),
      .st_wdata_is  (st_wdata[1*2*CRW_XLEN+:2*CRW_XLEN]),
      .st_wmask_is  (st_wmask[1*CRW_DW_BYTES+:CRW_DW_BYTES]),
      .st_kind_is   (st_kind[1*CRW_KIND_W+:CRW_KIND_W]),
      .st_func_is   (st_func[1*CRW_AMO_FN_W+:CRW_AMO_FN_W]),
      .st_full      (st_full[1]),
      .st_fill_is   (st_fill[1*2+:2]),
      .st_ripe_is   (st_ripe[1*2+:2]),
      .st_freg_is   (st_freg[1*2+:2]),
      .st_wo_freg_is(st_wo_freg[1*2+:2]),
      .st_fwait_is  (st_fwait[1*2+:2]),
      .st_frel_is   (st_frel[1*CRW_NUM_BANKS*2+:CRW_NUM_BANKS*2]),
      .st_gnt_is    (st_gnt[1*2+:2]),
      .st_fgnt_is   (st_fgnt[1*2+:2]),
      .st_held_is   (st_held[1]),
      .sc_ok_is     (sc_ok[1]),
      .st_rdata_wb  (st_rdata[1*CRW_XLEN+:CRW_XLEN]),
      .st_rue_wb    (st_rue[1]),
      .nx_valid_is  (nx_valid[1*2+:2]),
      .nx_dwaddr_is (nx_dwaddr[1*CRW_DWADDR_W+:CRW_DWADDR_W]),
      .nx_wdata_is  (nx_wdata[1*2*CRW_XLEN+:2*CRW_XLEN]),
      .nx_wmask_is  (nx_wmask[1*CRW_DW_BYTES+:CRW_DW_BYTES]),
      .nx_fill_is   (nx_fill[1*2+:2]),
      .nx_freg_is   (nx_freg[1*2+:2]),
      .nx_gnt_is    (nx_gnt[1*2+:2]),
      .pf_valid_is  (pf_valid[1*CRW_PF_DEPTH*2+:CRW_PF_DEPTH*2]),
      .pf_dwaddr_is (pf_dwaddr[1*CRW_PF_DEPTH*CRW_DWADDR_W+:CRW_PF_DEPTH*CRW_DWADDR_W]),
      .pf_freg_is   (pf_freg[1*CRW_PF_DEPTH*2+:CRW_PF_DEPTH*2]),
      .pf_gnt_is    (pf_gnt[1*CRW_PF_DEPTH*2+:CRW_PF_DEPTH*2])
  );

  // ---------------------------------------------------------------- crossbar
  crw_bxb u_bxb (
      .clk         (clk),
      .rst_ni      (rst_sync_n),
      .ld_valid    (ld_valid),
      .ld_waddr    (ld_waddr),
      .ld_gnt      (ld_gnt),
      .ld_rvalid   (ld_rvalid),
      .ld_rdata    (ld_rdata),
      .st_valid    (st_valid),
      .st_atom     (st_atom),
      .st_dwaddr   (st_dwaddr),
      .st_wdata    (st_wdata),
      .st_wmask    (st_wmask),
      .st_kind     (st_kind),
      .st_func     (st_func),
      .st_full     (st_full),
      .st_fill     (st_fill),
      .st_ripe     (st_ripe),
      .st_freg     (st_freg),
      .st_wo_freg  (st_wo_freg),
      .st_fwait    (st_fwait),
      .st_frel     (st_frel),
      .nx_valid    (nx_valid),
      .nx_dwaddr   (nx_dwaddr),
      .nx_wdata    (nx_wdata),
      .nx_wmask    (nx_wmask),
      .nx_fill     (nx_fill),
      .nx_freg     (nx_freg),
      .pf_valid    (pf_valid),
      .pf_dwaddr   (pf_dwaddr),
      .pf_freg     (pf_freg),
      .st_gnt      (st_gnt),
      .st_fgnt     (st_fgnt),
      .nx_gnt      (nx_gnt),
      .pf_gnt      (pf_gnt),
      .st_held     (st_held),
      .st_rvalid   (st_rvalid),
      .st_rdata    (st_rdata),
      .dma_valid   (dma_valid),
      .dma_we      (dma_we),
      .dma_dwaddr  (dma_dwaddr),
      .dma_wdata   (dma_wdata),
      .dma_wstrb   (dma_wstrb),
      .dma_gnt     (dma_gnt),
      .dma_rvalid  (dma_rvalid),
      .dma_rdata   (dma_rdata),
      .sc_ok       (sc_ok),
      .guard_valid (guard_valid),
      .guard_dwaddr(guard_dwaddr),
      .lr_gnt      (lr_gnt),
      .sc_gnt      (sc_gnt),
      .wr_valid    (wr_valid),
      .wr_dwaddr   (wr_dwaddr),
      .wr_gnt      (wr_gnt),
      .wr_last     (wr_last),
      .wr2_gnt     (wr2_gnt),
      .wr2_dwaddr  (wr2_dwaddr),
      .lr_ue       (lr_ue),
      .ld_rue      (ld_rue),
      .st_rue      (st_rue),
      .dma_rue     (dma_rue),
      .dma_poison  (dma_poison),
      .init_busy   (init_busy),
      .inj_armed   (inj_armed),
      .inj_used    (inj_used),
      .bank_req    (bank_req),
      .bank_op     (bank_op),
      .bank_lane   (bank_lane),
      .bank_agent  (bank_agent),
      .bank_row    (bank_row),
      .bank_freg   (bank_freg),
      .bank_wsel   (bank_wsel),
      .bank_wo_data(bank_wo_data),
      .bank_wo_mask(bank_wo_mask),
      .bank_wo_freg(bank_wo_freg),
      .bank_wo_func(bank_wo_func),
      .bank_wo_row (bank_wo_row),
      .bank_wo_op  (bank_wo_op),
      .bank_wo_rel (bank_wo_rel),
      .bank_inj    (bank_inj),
      .bank_hold   (bank_hold),
      .bank_frel   (bank_frel),
      .bank_rdata  (bank_rdata),
      .bank_rue    (bank_rue),
      .bank_fill_ue(bank_fill_ue)
  );

  // ---------------------------------------------------------------- banks
  genvar bank;
  generate
    for (bank = 0; bank < CRW_NUM_BANKS; bank = bank + 1) begin : g_bank
      crw_bank u_bank (
          .clk         (clk),
          .rst_ni      (rst_sync_n),
          .req         (bank_req[bank]),
          .op          (bank_op[bank*CRW_BOP_W+:CRW_BOP_W]),
          .lane        (bank_lane[bank*CRW_LANE_W+:CRW_LANE_W]),
          .agent       (bank_agent[bank*CRW_ERR_AGENT_W+:CRW_ERR_AGENT_W]),
          .row         (bank_row[bank*CRW_ROW_W+:CRW_ROW_W]),
          .freg        (bank_freg[bank*CRW_FREG_W+:CRW_FREG_W]),
          .wsel        (bank_wsel[bank*CRW_NUM_WSRC+:CRW_NUM_WSRC]),
          .wo_data     (bank_wo_data[bank*CRW_NUM_WSRC*CRW_XLEN+:CRW_NUM_WSRC*CRW_XLEN]),
          .wo_mask     (bank_wo_mask[bank*CRW_NUM_WSRC*CRW_WORD_BYTES+:CRW_NUM_WSRC*CRW_WORD_BYTES]),
          .wo_freg     (bank_wo_freg[bank*CRW_NUM_WSRC*CRW_FREG_W+:CRW_NUM_WSRC*CRW_FREG_W]),
          .wo_func     (bank_wo_func[bank*CRW_NUM_HARTS*CRW_AMO_FN_W+:CRW_NUM_HARTS*CRW_AMO_FN_W]),
          .wo_row      (bank_wo_row[bank*CRW_NUM_WSRC*CRW_ROW_W+:CRW_NUM_WSRC*CRW_ROW_W]),
          .wo_op       (bank_wo_op[bank*CRW_NUM_WSRC*CRW_BOP_W+:CRW_NUM_WSRC*CRW_BOP_W]),
          .wo_rel      (bank_wo_rel[bank*CRW_NUM_WSRC*CRW_FREG_W+:CRW_NUM_WSRC*CRW_FREG_W]),
          .inj         (bank_inj[bank]),
          .inj_flip    (inj_flip),
          .inj_double  (inj_double),
          .hold        (bank_hold[bank]),
          .frel        (bank_frel[bank*CRW_NUM_FREGS+:CRW_NUM_FREGS]),
          .rdata       (bank_rdata[bank*CRW_XLEN+:CRW_XLEN]),
          .rue         (bank_rue[bank]),
          .fill_ue     (bank_fill_ue[bank*CRW_NUM_FREGS+:CRW_NUM_FREGS]),
          .scrub_req   (scrub_req[bank]),
          .scrub_row   (scrub_row[bank*CRW_ROW_W+:CRW_ROW_W]),
          .scrub_ack   (scrub_ack[bank]),
          .init_valid  (init_busy),
          .init_row    (init_row),
          .err_ce      (err_ce[bank]),
          .err_ue      (err_ue[bank]),
          .err_syndrome(err_syndrome[bank*CRW_SYND_W+:CRW_SYND_W]),
          .err_row     (err_row[bank*CRW_ROW_W+:CRW_ROW_W]),
          .err_agent   (err_agent[bank*CRW_ERR_AGENT_W+:CRW_ERR_AGENT_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- atomics
  crw_amo u_amo (
      .clk         (clk),
      .rst_ni      (rst_sync_n),
      .st_valid    (st_valid),
      .st_kind     (st_kind),
      .st_dwaddr   (st_dwaddr),
      .sc_ok       (sc_ok),
      .lr_gnt      (lr_gnt),
      .sc_gnt      (sc_gnt),
      .wr_valid    (wr_valid),
      .wr_dwaddr   (wr_dwaddr),
      .wr_gnt      (wr_gnt),
      .wr_last     (wr_last),
      .wr2_gnt     (wr2_gnt),
      .wr2_dwaddr  (wr2_dwaddr),
      .lr_ue       (lr_ue),
      .guard_valid (guard_valid),
      .guard_dwaddr(guard_dwaddr)
  );

  // ---------------------------------------------------------------- AXI slave
  crw_axs #(
      .AXI_ID_W(AXI_ID_W)
  ) u_axs (
      .clk          (clk),
      .rst_ni       (rst_sync_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_awvalid(s_axi_awvalid & port_open),
      .s_axi_awready(axs_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid & port_open),
      .s_axi_wready (axs_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (axs_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_arvalid(s_axi_arvalid & port_open),
      .s_axi_arready(axs_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (axs_rvalid),
      .s_axi_rready (s_axi_rready),
      .dma_valid    (dma_valid),
      .dma_we       (dma_we),
      .dma_dwaddr   (dma_dwaddr),
      .dma_wdata    (dma_wdata),
      .dma_wstrb    (dma_wstrb),
      .dma_gnt      (dma_gnt),
      .dma_rvalid   (dma_rvalid),
      .dma_rdata    (dma_rdata),
      .dma_rue      (dma_rue),
      .dma_poison   (dma_poison)
  );

  // ---------------------------------------------------------------- ECC registers, scrubber, initialization
  crw_ecc u_ecc (
      .clk           (clk),
      .rst_ni        (rst_sync_n),
      .csr0_req_valid(h0_csr_req_valid & port_open & hart0_csr_ecc),
      .csr0_req_write(h0_csr_req_write),
      .csr0_req_addr (h0_csr_req_addr),
      .csr0_req_wdata(h0_csr_req_wdata),
      .csr0_rsp_valid(ecc0_rsp_valid),
      .csr0_rsp_rdata(ecc0_rsp_rdata),
      .csr0_rsp_error(ecc0_rsp_error),
      .csr1_req_valid(h1_csr_req_valid & port_open & hart1_csr_ecc),
      .csr1_req_write(h1_csr_req_write),
      .csr1_req_addr (h1_csr_req_addr),
      .csr1_req_wdata(h1_csr_req_wdata),
      .csr1_rsp_valid(ecc1_rsp_valid),
      .csr1_rsp_rdata(ecc1_rsp_rdata),
      .csr1_rsp_error(ecc1_rsp_error),
      .err_ce        (err_ce),
      .err_ue        (err_ue),
      .err_syndrome  (err_syndrome),
      .err_row       (err_row),
      .err_agent     (err_agent),
      .scrub_req     (scrub_req),
      .scrub_row     (scrub_row),
      .scrub_ack     (scrub_ack),
      .init_busy     (init_busy),
      .init_row      (init_row),
      .inj_armed     (inj_armed),
      .inj_flip      (inj_flip),
      .inj_double    (inj_double),
      .inj_used      (inj_used),
      .ecc_irq       (ecc_irq)
  );

  // ---------------------------------------------------------------- handshake outputs

  assign h0_req_ready     = hart0_req_ready & port_open;
  assign h0_rsp_valid     = hart0_rsp_valid & port_open;
  assign h0_csr_req_ready = hart0_csr_req_ready & port_open;
  assign h0_csr_rsp_valid = (hart0_csr_rsp_valid | ecc0_rsp_valid) & port_open;
  assign h1_req_ready     = hart1_req_ready & port_open;
  assign h1_rsp_valid     = hart1_rsp_valid & port_open;
  assign h1_csr_req_ready = hart1_csr_req_ready & port_open;
  assign h1_csr_rsp_valid = (hart1_csr_rsp_valid | ecc1_rsp_valid) & port_open;
  assign s_axi_awready    = axs_awready & port_open;
  assign s_axi_wready     = axs_wready & port_open;
  assign s_axi_bvalid     = axs_bvalid & port_open;
  assign s_axi_arready    = axs_arready & port_open;
  assign s_axi_rvalid     = axs_rvalid & port_open;

  // ---------------------------------------------------------------- CSR responses
  assign h0_csr_rsp_rdata = ecc0_rsp_valid ? ecc0_rsp_rdata : hart0_csr_rsp_rdata;
  assign h0_csr_rsp_error = ecc0_rsp_valid ? ecc0_rsp_error : hart0_csr_rsp_error;
  assign h1_csr_rsp_rdata = ecc1_rsp_valid ? ecc1_rsp_rdata : hart1_csr_rsp_rdata;
  assign h1_csr_rsp_error = ecc1_rsp_valid ? ecc1_rsp_error : hart1_csr_rsp_error;

endmodule
