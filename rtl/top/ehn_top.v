// ehn_top: Ermine-HN coherent home node, top level.
// N_CCP coherent ports (REQ, SNP, RSP and DAT in both directions), N_IOP I/O-coherent AXI4
// slave ports, N_MEM AXI4 memory master ports, an APB4 register port on its own clock, and
// the fault outputs. Units and their interfaces: doc/architecture.rst.
// Latency: a read into an idle home reaches ARVALID 5 cycles after its REQ handshake.
// Handshakes: every channel is valid/ready; valid never waits for ready.
// Every unit is instantiated and wired here. HN_STATUS's idle bits of the snoop unit, direct
// transfer, the memory interface, the I/O bridge and the atomic unit follow the tracker's idle.

module ehn_top (
  clk,
  rst_n,
  test_mode_i,
  ccp_req_valid_i,
  ccp_req_ready_o,
  ccp_req_opcode_i,
  ccp_req_txnid_i,
  ccp_req_addr_i,
  ccp_req_aop_i,
  ccp_req_asize_i,
  ccp_req_crd_i,
  ccp_req_par_i,
  ccp_snp_valid_o,
  ccp_snp_ready_i,
  ccp_snp_opcode_o,
  ccp_snp_hid_o,
  ccp_snp_addr_o,
  ccp_snp_par_o,
  ccp_hrsp_valid_o,
  ccp_hrsp_ready_i,
  ccp_hrsp_opcode_o,
  ccp_hrsp_txnid_o,
  ccp_hrsp_hid_o,
  ccp_hrsp_grant_o,
  ccp_hrsp_ack_cnt_o,
  ccp_hrsp_par_o,
  ccp_crsp_valid_i,
  ccp_crsp_ready_o,
  ccp_crsp_opcode_i,
  ccp_crsp_hid_i,
  ccp_crsp_par_i,
  ccp_hdat_valid_o,
  ccp_hdat_ready_i,
  ccp_hdat_opcode_o,
  ccp_hdat_txnid_o,
  ccp_hdat_hid_o,
  ccp_hdat_grant_o,
  ccp_hdat_ack_cnt_o,
  ccp_hdat_beat_o,
  ccp_hdat_data_o,
  ccp_hdat_poison_o,
  ccp_hdat_err_o,
  ccp_hdat_dpar_o,
  ccp_hdat_cpar_o,
  ccp_cdat_valid_i,
  ccp_cdat_ready_o,
  ccp_cdat_opcode_i,
  ccp_cdat_id_i,
  ccp_cdat_beat_i,
  ccp_cdat_data_i,
  ccp_cdat_be_i,
  ccp_cdat_poison_i,
  ccp_cdat_dpar_i,
  ccp_cdat_cpar_i,
  iop_awid_i,
  iop_awaddr_i,
  iop_awlen_i,
  iop_awsize_i,
  iop_awburst_i,
  iop_awlock_i,
  iop_awcache_i,
  iop_awprot_i,
  iop_awqos_i,
  iop_awvalid_i,
  iop_awready_o,
  iop_wdata_i,
  iop_wstrb_i,
  iop_wlast_i,
  iop_wvalid_i,
  iop_wready_o,
  iop_bid_o,
  iop_bresp_o,
  iop_bvalid_o,
  iop_bready_i,
  iop_arid_i,
  iop_araddr_i,
  iop_arlen_i,
  iop_arsize_i,
  iop_arburst_i,
  iop_arlock_i,
  iop_arcache_i,
  iop_arprot_i,
  iop_arqos_i,
  iop_arvalid_i,
  iop_arready_o,
  iop_rid_o,
  iop_rdata_o,
  iop_rresp_o,
  iop_rlast_o,
  iop_rvalid_o,
  iop_rready_i,
  mem_awid_o,
  mem_awaddr_o,
  mem_awlen_o,
  mem_awsize_o,
  mem_awburst_o,
  mem_awlock_o,
  mem_awcache_o,
  mem_awprot_o,
  mem_awqos_o,
  mem_awuser_o,
  mem_awvalid_o,
  mem_awready_i,
  mem_wdata_o,
  mem_wstrb_o,
  mem_wlast_o,
  mem_wvalid_o,
  mem_wready_i,
  mem_bid_i,
  mem_bresp_i,
  mem_bvalid_i,
  mem_bready_o,
  mem_arid_o,
  mem_araddr_o,
  mem_arlen_o,
  mem_arsize_o,
  mem_arburst_o,
  mem_arlock_o,
  mem_arcache_o,
  mem_arprot_o,
  mem_arqos_o,
  mem_arvalid_o,
  mem_arready_i,
  mem_rid_i,
  mem_rdata_i,
  mem_rresp_i,
  mem_rlast_i,
  mem_rvalid_i,
  mem_rready_o,
  apb_pclk,
  apb_presetn,
  apb_psel_i,
  apb_penable_i,
  apb_pwrite_i,
  apb_paddr_i,
  apb_pwdata_i,
  apb_pstrb_i,
  apb_pprot_i,
  apb_prdata_o,
  apb_pready_o,
  apb_pslverr_o,
  irq_fault_o,
  fault_n_o
);

  // -------------------------------------------------------------------------
  // Parameters (doc/architecture.rst, top-level parameters)
  // -------------------------------------------------------------------------
  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter N_MEM = 2;  // memory ports, 1, 2 or 4
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter SF_SETS = 2048;  // snoop-filter sets, power of 2, 16 to 4096
  parameter SF_WAYS = 16;  // snoop-filter ways, power of 2, 2 to 16
  parameter IOP_DATA_W = 128;  // I/O port data width, 64 or 128
  parameter IOP_ID_W = 4;  // I/O port AXI ID width, 1 to 8
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter IOP_ADDR_W = 48;  // I/O port AXI address width, PA_W to 64 (above PA_W: DECERR)
  parameter [N_CCP-1:0] CCP_RC_MASK = {N_CCP{1'b0}};  // reset CLASS of each port

  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  `include "ehn_sm_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam IOP_STRB_W = IOP_DATA_W / 8;
  localparam MI_WBB_DEPTH = 64;  // memory interface: write-back buffer entries per port
  localparam MI_WBB_IDX_W = $clog2(MI_WBB_DEPTH);
  // Tracker entries that hold requests (TRK_REQ_ENTRIES), as the tracker reserves them
  `include "ehn_trk_res.vh"
  // Sideband carried through the snoop-filter pipeline:
  // {trk, src, class, opcode, txnid, spec, line}
  localparam SIDE_W = TRK_W + SRC_W + CLASS_W + CCP_REQ_OPC_W + CCP_TXN_W + 1 + LINE_W;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  // Core clock and reset (active low, asynchronous assertion)
  input wire clk;
  input wire rst_n;
  // Scan test mode: bypasses the reset synchronizers (static; tie to 0 in functional use)
  input wire test_mode_i;

  // Coherent ports: REQ, client to home
  input wire [N_CCP-1:0] ccp_req_valid_i;
  output wire [N_CCP-1:0] ccp_req_ready_o;
  input wire [N_CCP*CCP_REQ_OPC_W-1:0] ccp_req_opcode_i;
  input wire [N_CCP*CCP_TXN_W-1:0] ccp_req_txnid_i;
  input wire [N_CCP*PA_W-1:0] ccp_req_addr_i;
  input wire [N_CCP*CCP_AOP_W-1:0] ccp_req_aop_i;
  input wire [N_CCP*CCP_ASIZE_W-1:0] ccp_req_asize_i;
  input wire [N_CCP-1:0] ccp_req_crd_i;
  input wire [N_CCP-1:0] ccp_req_par_i;
  // Coherent ports: SNP, home to client
  output wire [N_CCP-1:0] ccp_snp_valid_o;
  input wire [N_CCP-1:0] ccp_snp_ready_i;
  output wire [N_CCP*CCP_SNP_OPC_W-1:0] ccp_snp_opcode_o;
  output wire [N_CCP*CCP_HID_W-1:0] ccp_snp_hid_o;
  output wire [N_CCP*PA_W-1:0] ccp_snp_addr_o;
  output wire [N_CCP-1:0] ccp_snp_par_o;
  // Coherent ports: RSP, home to client
  output wire [N_CCP-1:0] ccp_hrsp_valid_o;
  input wire [N_CCP-1:0] ccp_hrsp_ready_i;
  output wire [N_CCP*CCP_RSP_OPC_W-1:0] ccp_hrsp_opcode_o;
  output wire [N_CCP*CCP_TXN_W-1:0] ccp_hrsp_txnid_o;
  output wire [N_CCP*CCP_HID_W-1:0] ccp_hrsp_hid_o;
  output wire [N_CCP*CCP_GRANT_W-1:0] ccp_hrsp_grant_o;
  output wire [N_CCP*CCP_ACK_W-1:0] ccp_hrsp_ack_cnt_o;
  output wire [N_CCP-1:0] ccp_hrsp_par_o;
  // Coherent ports: RSP, client to home
  input wire [N_CCP-1:0] ccp_crsp_valid_i;
  output wire [N_CCP-1:0] ccp_crsp_ready_o;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] ccp_crsp_opcode_i;
  input wire [N_CCP*CCP_HID_W-1:0] ccp_crsp_hid_i;
  input wire [N_CCP-1:0] ccp_crsp_par_i;
  // Coherent ports: DAT, home to client
  output wire [N_CCP-1:0] ccp_hdat_valid_o;
  input wire [N_CCP-1:0] ccp_hdat_ready_i;
  output wire [N_CCP*CCP_DAT_OPC_W-1:0] ccp_hdat_opcode_o;
  output wire [N_CCP*CCP_TXN_W-1:0] ccp_hdat_txnid_o;
  output wire [N_CCP*CCP_HID_W-1:0] ccp_hdat_hid_o;
  output wire [N_CCP*CCP_GRANT_W-1:0] ccp_hdat_grant_o;
  output wire [N_CCP*CCP_ACK_W-1:0] ccp_hdat_ack_cnt_o;
  output wire [N_CCP*EHN_BEAT_IDX_W-1:0] ccp_hdat_beat_o;
  output wire [N_CCP*EHN_BEAT_W-1:0] ccp_hdat_data_o;
  output wire [N_CCP-1:0] ccp_hdat_poison_o;
  output wire [N_CCP-1:0] ccp_hdat_err_o;
  output wire [N_CCP*EHN_DAT_PAR_W-1:0] ccp_hdat_dpar_o;
  output wire [N_CCP-1:0] ccp_hdat_cpar_o;
  // Coherent ports: DAT, client to home
  input wire [N_CCP-1:0] ccp_cdat_valid_i;
  output wire [N_CCP-1:0] ccp_cdat_ready_o;
  input wire [N_CCP*CCP_DAT_OPC_W-1:0] ccp_cdat_opcode_i;
  input wire [N_CCP*CCP_HID_W-1:0] ccp_cdat_id_i;
  input wire [N_CCP*EHN_BEAT_IDX_W-1:0] ccp_cdat_beat_i;
  input wire [N_CCP*EHN_BEAT_W-1:0] ccp_cdat_data_i;
  input wire [N_CCP*EHN_BEAT_BE_W-1:0] ccp_cdat_be_i;
  input wire [N_CCP-1:0] ccp_cdat_poison_i;
  input wire [N_CCP*EHN_DAT_PAR_W-1:0] ccp_cdat_dpar_i;
  input wire [N_CCP-1:0] ccp_cdat_cpar_i;

  // I/O ports: AXI4 slaves
  input wire [N_IOP*IOP_ID_W-1:0] iop_awid_i;
  input wire [N_IOP*IOP_ADDR_W-1:0] iop_awaddr_i;
  input wire [N_IOP*AXI_LEN_W-1:0] iop_awlen_i;
  input wire [N_IOP*AXI_SIZE_W-1:0] iop_awsize_i;
  input wire [N_IOP*AXI_BURST_W-1:0] iop_awburst_i;
  input wire [N_IOP-1:0] iop_awlock_i;
  input wire [N_IOP*AXI_CACHE_W-1:0] iop_awcache_i;
  input wire [N_IOP*AXI_PROT_W-1:0] iop_awprot_i;
  input wire [N_IOP*AXI_QOS_W-1:0] iop_awqos_i;
  input wire [N_IOP-1:0] iop_awvalid_i;
  output wire [N_IOP-1:0] iop_awready_o;
  input wire [N_IOP*IOP_DATA_W-1:0] iop_wdata_i;
  input wire [N_IOP*IOP_STRB_W-1:0] iop_wstrb_i;
  input wire [N_IOP-1:0] iop_wlast_i;
  input wire [N_IOP-1:0] iop_wvalid_i;
  output wire [N_IOP-1:0] iop_wready_o;
  output wire [N_IOP*IOP_ID_W-1:0] iop_bid_o;
  output wire [N_IOP*AXI_RESP_W-1:0] iop_bresp_o;
  output wire [N_IOP-1:0] iop_bvalid_o;
  input wire [N_IOP-1:0] iop_bready_i;
  input wire [N_IOP*IOP_ID_W-1:0] iop_arid_i;
  input wire [N_IOP*IOP_ADDR_W-1:0] iop_araddr_i;
  input wire [N_IOP*AXI_LEN_W-1:0] iop_arlen_i;
  input wire [N_IOP*AXI_SIZE_W-1:0] iop_arsize_i;
  input wire [N_IOP*AXI_BURST_W-1:0] iop_arburst_i;
  input wire [N_IOP-1:0] iop_arlock_i;
  input wire [N_IOP*AXI_CACHE_W-1:0] iop_arcache_i;
  input wire [N_IOP*AXI_PROT_W-1:0] iop_arprot_i;
  input wire [N_IOP*AXI_QOS_W-1:0] iop_arqos_i;
  input wire [N_IOP-1:0] iop_arvalid_i;
  output wire [N_IOP-1:0] iop_arready_o;
  output wire [N_IOP*IOP_ID_W-1:0] iop_rid_o;
  output wire [N_IOP*IOP_DATA_W-1:0] iop_rdata_o;
  output wire [N_IOP*AXI_RESP_W-1:0] iop_rresp_o;
  output wire [N_IOP-1:0] iop_rlast_o;
  output wire [N_IOP-1:0] iop_rvalid_o;
  input wire [N_IOP-1:0] iop_rready_i;

  // Memory ports: AXI4 masters, 256-bit data, poison on AWUSER
  output wire [N_MEM*MEM_ID_W-1:0] mem_awid_o;
  output wire [N_MEM*PA_W-1:0] mem_awaddr_o;
  output wire [N_MEM*AXI_LEN_W-1:0] mem_awlen_o;
  output wire [N_MEM*AXI_SIZE_W-1:0] mem_awsize_o;
  output wire [N_MEM*AXI_BURST_W-1:0] mem_awburst_o;
  output wire [N_MEM-1:0] mem_awlock_o;
  output wire [N_MEM*AXI_CACHE_W-1:0] mem_awcache_o;
  output wire [N_MEM*AXI_PROT_W-1:0] mem_awprot_o;
  output wire [N_MEM*AXI_QOS_W-1:0] mem_awqos_o;
  output wire [N_MEM*MEM_AWUSER_W-1:0] mem_awuser_o;
  output wire [N_MEM-1:0] mem_awvalid_o;
  input wire [N_MEM-1:0] mem_awready_i;
  output wire [N_MEM*EHN_BEAT_W-1:0] mem_wdata_o;
  output wire [N_MEM*EHN_BEAT_BE_W-1:0] mem_wstrb_o;
  output wire [N_MEM-1:0] mem_wlast_o;
  output wire [N_MEM-1:0] mem_wvalid_o;
  input wire [N_MEM-1:0] mem_wready_i;
  input wire [N_MEM*MEM_ID_W-1:0] mem_bid_i;
  input wire [N_MEM*AXI_RESP_W-1:0] mem_bresp_i;
  input wire [N_MEM-1:0] mem_bvalid_i;
  output wire [N_MEM-1:0] mem_bready_o;
  output wire [N_MEM*MEM_ID_W-1:0] mem_arid_o;
  output wire [N_MEM*PA_W-1:0] mem_araddr_o;
  output wire [N_MEM*AXI_LEN_W-1:0] mem_arlen_o;
  output wire [N_MEM*AXI_SIZE_W-1:0] mem_arsize_o;
  output wire [N_MEM*AXI_BURST_W-1:0] mem_arburst_o;
  output wire [N_MEM-1:0] mem_arlock_o;
  output wire [N_MEM*AXI_CACHE_W-1:0] mem_arcache_o;
  output wire [N_MEM*AXI_PROT_W-1:0] mem_arprot_o;
  output wire [N_MEM*AXI_QOS_W-1:0] mem_arqos_o;
  output wire [N_MEM-1:0] mem_arvalid_o;
  input wire [N_MEM-1:0] mem_arready_i;
  input wire [N_MEM*MEM_ID_W-1:0] mem_rid_i;
  input wire [N_MEM*EHN_BEAT_W-1:0] mem_rdata_i;
  input wire [N_MEM*AXI_RESP_W-1:0] mem_rresp_i;
  input wire [N_MEM-1:0] mem_rlast_i;
  input wire [N_MEM-1:0] mem_rvalid_i;
  output wire [N_MEM-1:0] mem_rready_o;

  // APB4 register port, own clock and reset
  input wire apb_pclk;
  input wire apb_presetn;
  input wire apb_psel_i;
  input wire apb_penable_i;
  input wire apb_pwrite_i;
  input wire [REG_ADDR_W-1:0] apb_paddr_i;
  input wire [REG_DATA_W-1:0] apb_pwdata_i;
  input wire [REG_DATA_W/8-1:0] apb_pstrb_i;
  input wire [2:0] apb_pprot_i;
  output wire [REG_DATA_W-1:0] apb_prdata_o;
  output wire apb_pready_o;
  output wire apb_pslverr_o;

  // Fault reporting (core clock domain)
  output wire irq_fault_o;  // any enabled fault status set
  output wire fault_n_o;  // low: a fatal fault is set

  // -------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------
  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_top: N_CCP must be 1 to 16");
    end
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_n_iop
      $error("ehn_top: N_IOP must be 1 to 8");
    end
    if (N_MEM != 1 && N_MEM != 2 && N_MEM != 4) begin : g_bad_n_mem
      $error("ehn_top: N_MEM must be 1, 2 or 4");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_top: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (SF_SETS < 16 || SF_SETS > 4096 || (1 << $clog2(SF_SETS)) != SF_SETS) begin : g_bad_sets
      $error("ehn_top: SF_SETS must be a power of 2 from 16 to 4096");
    end
    if (SF_WAYS < 2 || SF_WAYS > 16 || (1 << WAY_W) != SF_WAYS) begin : g_bad_ways
      $error("ehn_top: SF_WAYS must be a power of 2 from 2 to 16");
    end
    if (IOP_DATA_W != 64 && IOP_DATA_W != 128) begin : g_bad_iop_w
      $error("ehn_top: IOP_DATA_W must be 64 or 128");
    end
    if (IOP_ID_W < 1 || IOP_ID_W > 8) begin : g_bad_iop_id
      $error("ehn_top: IOP_ID_W must be 1 to 8");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_top: PA_W must be 32 to 52");
    end
    if (IOP_ADDR_W < PA_W || IOP_ADDR_W > 64) begin : g_bad_iop_addr_w
      $error("ehn_top: IOP_ADDR_W must be PA_W to 64");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Resets: asynchronous assertion, release synchronized to each clock
  // -------------------------------------------------------------------------
  wire core_rst_n;
  wire apb_rst_n;

  ehn_rst_sync u_core_rst_sync (
    .clk        (clk),
    .rst_n_i    (rst_n),
    .test_mode_i(test_mode_i),
    .rst_n_o    (core_rst_n)
  );

  ehn_rst_sync u_apb_rst_sync (
    .clk        (apb_pclk),
    .rst_n_i    (apb_presetn),
    .test_mode_i(test_mode_i),
    .rst_n_o    (apb_rst_n)
  );

  // -------------------------------------------------------------------------
  // Internal signals, grouped by the interface they form
  // -------------------------------------------------------------------------
  // Configuration and status
  wire                           cfg_en;
  wire [            PROTO_W-1:0] cfg_proto;
  wire [              N_CCP-1:0] cfg_port_class;
  wire [N_CCP*PORT_WEIGHT_W-1:0] cfg_port_weight;
  wire [         REG_DATA_W-1:0] cfg_tmo_snp;
  wire [         REG_DATA_W-1:0] cfg_tmo_req;
  wire [         REG_DATA_W-1:0] cfg_tmo_mem;
  wire [              FLT_N-1:0] cfg_flt_en;
  wire [              FLT_N-1:0] cfg_flt_fatal;
  wire                           cfg_iso_auto;
  wire [      ERRINJ_KIND_W-1:0] cfg_errinj_kind;  // HN_ERRINJ.KIND
  wire [         REG_DATA_W-1:0] cfg_errinj1;  // HN_ERRINJ1: way, word, link, entry
  wire                           trk_idle;

  // Register block to and from the safety manager
  wire [              FLT_N-1:0] rg_status_clr;
  wire                           rg_ovf_clr;
  wire [              FLT_N-1:0] rg_lost_clr;
  wire                           rg_log_clr;
  wire                           rg_errinj_wr;
  wire [       ERRINJ_SEL_W-1:0] rg_errinj_sel;
  wire [      ERRINJ_PORT_W-1:0] rg_errinj_port;
  wire [              N_CCP-1:0] rg_iso_set;
  wire [              N_CCP-1:0] rg_iso_clr;
  wire [              FLT_N-1:0] sm_status;
  wire [         REG_DATA_W-1:0] sm_log0;
  wire [         REG_DATA_W-1:0] sm_log1;
  wire [         REG_DATA_W-1:0] sm_log2;
  wire                           sm_ovf;
  wire [              FLT_N-1:0] sm_lost;
  wire [    FLT_N*FLT_CNT_W-1:0] sm_cnt;
  wire [       ERRINJ_SEL_W-1:0] sm_errinj_sel;
  wire [      ERRINJ_PORT_W-1:0] sm_errinj_port;
  wire [              N_CCP-1:0] sm_iso;

  // Fault records into the safety manager, one per source
  wire [              FLT_N-1:0] flt_valid;
  wire [        FLT_N*SRC_W-1:0] flt_port;
  wire [        FLT_N*TRK_W-1:0] flt_trk;
  wire [    FLT_N*FLT_LOC_W-1:0] flt_loc;
  wire [       FLT_N*LINE_W-1:0] flt_line;
  wire [    FLT_N*FLT_NUM_W-1:0] flt_num;
  wire [        FLT_N*N_CCP-1:0] flt_ports;

  // Safety manager outputs whose receivers are not built yet
  wire                           sm_tmo_err_valid;
  wire [         TMO_KIND_W-1:0] sm_tmo_err_kind;
  wire [              TRK_W-1:0] sm_tmo_err_trk;
  wire                           sm_inj_sf_sgl;
  wire                           sm_inj_sf_dbl;
  wire [              N_CCP-1:0] sm_inj_ccp_par;

  // Ingress to tracker: admitted request
  wire                           ing_req_valid;
  wire                           ing_req_ready;
  wire [              SRC_W-1:0] ing_req_src;
  wire [            CLASS_W-1:0] ing_req_class;
  wire [      CCP_REQ_OPC_W-1:0] ing_req_opcode;
  wire [          CCP_TXN_W-1:0] ing_req_txnid;
  wire [               PA_W-1:0] ing_req_addr;
  wire [          CCP_AOP_W-1:0] ing_req_aop;
  wire [        CCP_ASIZE_W-1:0] ing_req_asize;
  wire [      CCP_WD_SLOT_W-1:0] ing_req_wslot;

  // I/O bridge line requests into the ingress
  wire                           iob_req_valid;
  wire                           ing_iob_req_ready;
  wire [              SRC_W-1:0] iob_req_src;
  wire [      CCP_REQ_OPC_W-1:0] iob_req_opcode;
  wire [          CCP_TXN_W-1:0] iob_req_txnid;
  wire [               PA_W-1:0] iob_req_addr;
  // I/O bridge fault events per I/O port: protocol errors and DECERR; exclusive accesses
  wire [              N_IOP-1:0] iob_flt_proto;
  wire [              N_IOP-1:0] iob_flt_excl;
  wire                           iob_fl_full;  // the action's I/O PutV writes the whole line

  // Ingress faults: OR over ports (HN_FLT_STATUS) and per port (for the safety manager)
  wire                           ing_flt_parity;
  wire                           ing_flt_illegal;
  wire                           crsp_flt_parity;
  wire                           crsp_flt_illegal;
  wire [              N_CCP-1:0] ing_flt_req_parity;
  wire [              N_CCP-1:0] ing_flt_req_illegal;
  wire [              N_CCP-1:0] ing_flt_dat_parity;
  wire [              N_CCP-1:0] ing_flt_dat_illegal;
  wire [              N_CCP-1:0] crsp_flt_port_parity;
  wire [              N_CCP-1:0] crsp_flt_port_illegal;

  // Ingress responses (RETRY, CREDIT, ERR) to the RSP output
  wire [              N_CCP-1:0] ing_irsp_valid;
  wire [              N_CCP-1:0] rspo_irsp_ready;
  wire [              N_CCP-1:0] rspo_irsp_room2;
  wire [              N_CCP-1:0] rspo_irsp_empty;
  wire [N_CCP*CCP_RSP_OPC_W-1:0] ing_irsp_opcode;
  wire [    N_CCP*CCP_TXN_W-1:0] ing_irsp_txnid;
  wire [              N_CCP-1:0] ing_irsp_class;

  // Response credits, RSP output to tracker; relay credits, RSP output to the snoop unit
  wire [              N_CCP-1:0] rspo_rsp_crd_ret;
  wire [              N_CCP-1:0] rspo_rly_crd_ret;

  // Snoop data from the ingress (consumed by snoop collection, not yet implemented)
  wire [              N_CCP-1:0] ing_snp_dat_valid;
  wire [N_CCP*CCP_DAT_OPC_W-1:0] ing_snp_dat_opcode;
  wire [    N_CCP*CCP_HID_W-1:0] ing_snp_dat_hid;
  wire [              N_CCP-1:0] ing_snp_dat_beat;
  wire [   N_CCP*EHN_BEAT_W-1:0] ing_snp_dat_data;
  wire [              N_CCP-1:0] ing_snp_dat_poison;

  // Write-data slots: read by the memory interface, released by it or by the tracker
  wire [         CCP_PORT_W-1:0] mi_wd_rd_port;
  wire [      CCP_WD_SLOT_W-1:0] mi_wd_rd_slot;
  wire [         EHN_LINE_W-1:0] ing_wd_rd_data;
  wire [      EHN_LINE_BE_W-1:0] ing_wd_rd_be;
  wire                           ing_wd_rd_poison;
  wire                           mi_wd_rel_valid;
  wire [         CCP_PORT_W-1:0] mi_wd_rel_port;
  wire [      CCP_WD_SLOT_W-1:0] mi_wd_rel_slot;
  wire                           trk_wd_rel_valid;
  wire [         CCP_PORT_W-1:0] trk_wd_rel_port;
  wire [      CCP_WD_SLOT_W-1:0] trk_wd_rel_slot;

  // Client completions and snoop answers (client-to-home RSP intake)
  wire [              N_CCP-1:0] crsp_comp_valid;
  wire [        N_CCP*TRK_W-1:0] crsp_comp_trk;
  wire [              N_CCP-1:0] crsp_snp_valid;
  wire [N_CCP*CCP_RSP_OPC_W-1:0] crsp_snp_opcode;
  wire [        N_CCP*TRK_W-1:0] crsp_snp_trk;

  // Tracker to snoop filter: lookup
  wire                           trk_lk_valid;
  wire                           sf_lk_valid;
  wire                           sf_lk_ready;
  wire [             LINE_W-1:0] trk_lk_line;
  wire [              TRK_W-1:0] trk_lk_trk;
  wire [              SRC_W-1:0] trk_lk_src;
  wire [            CLASS_W-1:0] trk_lk_class;
  wire [      CCP_REQ_OPC_W-1:0] trk_lk_opcode;
  wire [          CCP_TXN_W-1:0] trk_lk_txnid;
  wire                           trk_lk_spec_rd;
  wire                           trk_lk_kill;

  // Tracker free event (for the ingress's credit accounting; not connected yet)
  wire                           trk_free_valid;
  wire [              SRC_W-1:0] trk_free_src;
  // COMP_ACK naming another client's entry, per port (illegal message)
  wire [              N_CCP-1:0] trk_flt_comp;
  wire [             SIDE_W-1:0] trk_lk_side;

  // Snoop filter to protocol engine: result
  wire                           sf_rs_valid;
  wire [             SIDE_W-1:0] sf_rs_side;
  wire                           sf_rs_hit;
  wire [              WAY_W-1:0] sf_rs_way;
  wire                           sf_rs_alloc_ok;
  wire [           DIR_ST_W-1:0] sf_rs_state;
  wire [         CCP_PORT_W-1:0] sf_rs_owner;
  wire [              N_CCP-1:0] sf_rs_sharers;
  // Directory errors of the result: the lowest recoverable way and the set fence
  wire                           sf_rs_rec;
  wire [              WAY_W-1:0] sf_rs_rec_way;
  wire                           sf_rs_rec_live;
  wire                           sf_rs_rec_hit;
  wire [       LINE_W-SET_W-1:0] sf_rs_rec_tag;
  wire                           sf_rs_rec_state;
  wire                           sf_rs_fence;
  wire [              TRK_W-1:0] sf_rs_trk;
  wire [              SRC_W-1:0] sf_rs_src;
  wire [            CLASS_W-1:0] sf_rs_class;
  wire [      CCP_REQ_OPC_W-1:0] sf_rs_opcode;
  wire [          CCP_TXN_W-1:0] sf_rs_txnid;
  wire                           sf_rs_spec_rd;
  wire [             LINE_W-1:0] sf_rs_line;
  wire                           sf_flt_corr;
  wire                           sf_flt_uncorr;

  // Protocol engine to snoop filter: update
  wire                           pe_up_valid;
  wire [              WAY_W-1:0] pe_up_way;
  wire [           DIR_ST_W-1:0] pe_up_state;
  wire [         CCP_PORT_W-1:0] pe_up_owner;
  wire [              N_CCP-1:0] pe_up_sharers;

  // Protocol engine action
  wire                           pe_act_valid;
  wire [              TRK_W-1:0] pe_act_trk;
  wire [              SRC_W-1:0] pe_act_src;
  wire [          CCP_TXN_W-1:0] pe_act_txnid;
  wire [             DSRC_W-1:0] pe_act_data_src;
  wire                           pe_act_spec_rd;
  wire                           pe_act_mem_rd;
  wire [             LINE_W-1:0] pe_act_line;
  wire                           pe_act_mem_wr;
  wire                           pe_act_wr_poison;
  wire                           pe_act_wd_drop;
  wire [             RSPK_W-1:0] pe_act_rsp;
  wire [        CCP_GRANT_W-1:0] pe_act_grant;
  wire [          CCP_ACK_W-1:0] pe_act_ack_cnt;
  wire                           pe_act_expect_comp;
  wire [             SNPK_W-1:0] pe_act_fwd;
  wire [         CCP_PORT_W-1:0] pe_act_fwd_port;
  wire [              N_CCP-1:0] pe_act_inv_mask;
  wire                           pe_act_snp_wb;
  wire                           pe_act_fwd_clean;
  wire                           pe_act_err;
  wire                           pe_act_uncorr;
  wire                           pe_act_sf_full;
  wire [             WAIT_W-1:0] pe_act_wait;
  wire                           pe_act_evict;
  wire                           pe_act_set_free;
  wire                           pe_up_evict;
  wire                           pe_up_recover;
  wire                           pe_act_again;
  wire                           pe_act_holder;
  wire                           pe_act_dir_state;
  wire [             LINE_W-1:0] pe_act_dir_line;

  // Back-invalidation: victim of a result, evicted line, victim entries free
  wire                           sf_rs_vic_ok;
  wire                           sf_rs_busy_any;
  wire                           sf_ev_valid;
  wire [             LINE_W-1:0] sf_ev_line;
  wire                           trk_vic_room1;
  wire                           trk_vic_room2;
  wire                           sf_vic_claim;

  // Directory fault event (for the safety manager): the requester's port, its tracker entry,
  // the set and the recoverable way met by an act_uncorr action (act_dir_state: a corrupt code,
  // FLT_DIR_STATE; else FLT_SF_UNCORR; act_dir_line: the way's own line)
  wire [              WAY_W-1:0] pe_act_uncorr_way;
  wire                           flt_dir_valid;
  wire [         CCP_PORT_W-1:0] flt_dir_port;
  wire [              TRK_W-1:0] flt_dir_trk;
  wire [              SET_W-1:0] flt_dir_set;
  wire [              WAY_W-1:0] flt_dir_way;
  // DIR_TAG (FLT_DIR_TAG, fatal at reset): a tag-lost way of the snoop filter, its set and way;
  // the software clear of a way (HN_SF_CLR) and the isolation sweep's status (HN_ISO_SWEEP)
  wire                           sf_flt_dir_tag;
  wire [              SET_W-1:0] sf_flt_dir_set;
  wire [              WAY_W-1:0] sf_flt_dir_way;
  wire                           sf_clr_busy;
  wire                           sf_iso_busy;
  wire [                SET_W:0] sf_iso_left;

  // Tracker to memory interface
  wire                           trk_mr_valid;
  wire                           mi_mr_ready;
  wire [              TRK_W-1:0] trk_mr_trk;
  wire [             LINE_W-1:0] trk_mr_line;
  wire [              N_MEM-1:0] mi_mr_sel;  // memory port of the read (one read input a port)
  wire [              N_MEM-1:0] mi_mr_port_ready;
  wire                           trk_mw_valid;
  wire                           mi_mw_ready;
  wire [              TRK_W-1:0] trk_mw_trk;
  wire [             LINE_W-1:0] trk_mw_line;
  wire [         CCP_PORT_W-1:0] trk_mw_port;
  wire [      CCP_WD_SLOT_W-1:0] trk_mw_slot;
  wire                           trk_mw_poison;
  wire                           mi_mw_done_valid;
  wire [              TRK_W-1:0] mi_mw_done_trk;

  // Memory interface to direct transfer: read data per memory port
  wire [              N_MEM-1:0] mi_md_valid;
  wire [              N_MEM-1:0] dtx_md_ready;
  wire [        N_MEM*TRK_W-1:0] mi_md_trk;
  wire [              N_MEM-1:0] mi_md_beat;
  wire [   N_MEM*EHN_BEAT_W-1:0] mi_md_data;
  wire [              N_MEM-1:0] mi_md_poison;
  wire                           mi_flt_mem_resp;

  // Direct transfer to tracker: memory reads finished
  wire [              N_MEM-1:0] dtx_rd_done_valid;
  wire [        N_MEM*TRK_W-1:0] dtx_rd_done_trk;

  // Snoop issue and collection
  wire                           trk_lk_ready;
  wire [          TRK_DEPTH-1:0] snp_done;
  wire [          TRK_DEPTH-1:0] snp_busy;
  wire                           snp_flt_illegal;
  wire                           snp_rly_valid;
  wire                           rspo_rly_ready;
  wire [         CCP_PORT_W-1:0] snp_rly_port;
  wire [          CCP_TXN_W-1:0] snp_rly_txnid;
  wire [          CCP_HID_W-1:0] snp_rly_hid;
  // Relays of an isolated requester: the tracker's stop flags and RSPH_ERR answers, and the
  // snoop unit's relay credits for the tracker's stop timer
  wire [              N_CCP-1:0] snp_rly_crd_ok;
  wire [              N_CCP-1:0] trk_rsp_stop;
  wire [          TRK_DEPTH-1:0] trk_rly_kill;

  // Forwarded snoop data: direct transfer to the snoop unit and to the memory interface
  wire [              N_CCP-1:0] dtx_sd_ready;
  wire [              N_CCP-1:0] dtx_fwd_done_valid;
  wire [        N_CCP*TRK_W-1:0] dtx_fwd_done_trk;
  wire                           dtx_swb_valid;
  wire                           mi_swb_ready;
  wire [              TRK_W-1:0] dtx_swb_trk;
  wire [             LINE_W-1:0] dtx_swb_line;
  wire [         EHN_LINE_W-1:0] dtx_swb_data;
  wire                           dtx_swb_poison;
  wire                           dtx_stray_valid;
  wire [         CCP_PORT_W-1:0] dtx_stray_port;
  wire [              N_CCP-1:0] dtx_ans_port;
  wire [              TRK_W-1:0] dtx_ans_trk;
  wire [    TRK_DEPTH*N_CCP-1:0] snp_ans_ok;

  // Atomic unit: operand slot read and release (ingress), result write-back (memory
  // interface), old-line return (direct transfer), done (tracker)
  wire [         CCP_PORT_W-1:0] at_op_wd_port;
  wire [      CCP_WD_SLOT_W-1:0] at_op_wd_slot;
  wire [         EHN_LINE_W-1:0] ing_op_wd_data;
  wire                           ing_op_wd_poison;
  wire                           at_op_rel_valid;
  wire [         CCP_PORT_W-1:0] at_op_rel_port;
  wire [      CCP_WD_SLOT_W-1:0] at_op_rel_slot;
  wire                           at_ln_ready;
  wire                           at_wb_valid;
  wire                           mi_wb_ready;
  wire [              TRK_W-1:0] at_wb_trk;
  wire [             LINE_W-1:0] at_wb_line;
  wire [         EHN_LINE_W-1:0] at_wb_data;
  wire                           at_wb_poison;
  wire                           at_rt_valid;
  wire [              TRK_W-1:0] at_rt_trk;
  wire [         CCP_PORT_W-1:0] at_rt_port;
  wire [          CCP_TXN_W-1:0] at_rt_txnid;
  wire [         EHN_LINE_W-1:0] at_rt_data;
  wire                           at_rt_poison;
  wire                           at_done_valid;
  wire [              TRK_W-1:0] at_done_trk;

  // Tracker to response output
  wire                           trk_rsp_valid;
  wire                           rspo_rsp_ready;
  wire [         CCP_PORT_W-1:0] trk_rsp_port;
  wire [      CCP_RSP_OPC_W-1:0] trk_rsp_opcode;
  wire [          CCP_TXN_W-1:0] trk_rsp_txnid;
  wire [          CCP_HID_W-1:0] trk_rsp_hid;
  wire [        CCP_GRANT_W-1:0] trk_rsp_grant;
  wire [          CCP_ACK_W-1:0] trk_rsp_ack_cnt;

  // -------------------------------------------------------------------------
  // Register block
  // -------------------------------------------------------------------------
  // HN_STATUS occupancy, bit i = HN_STATUS bit i + 1 (TRK, ING, SNP, DTX, MEM, IOB, ATOM). Only
  // the tracker and the ingress have occupancy outputs today: the snoop unit, direct transfer,
  // memory interface, I/O bridge and atomic unit bits follow the tracker's idle until each
  // unit's own occupancy output is built. The isolation sweep status comes from the snoop
  // filter (sf_iso_busy, sf_iso_left).
  wire [  HN_STATUS_UNITS_W-1:0] rg_st_idle;
  wire                           rg_st_sweep_busy;
  wire [       SWEEP_LEFT_W-1:0] rg_st_sweep_left;
  wire [              N_CCP-1:0] rg_st_crd_busy;
  // Ingress time base and per-port soft reset (HN_TMO_ING, HN_PORTRST)
  wire [          TMO_ING_W-1:0] cfg_tmo_ing;
  wire [              N_CCP-1:0] rg_port_srst;
  // Snoop-filter way clear (HN_SF_CLR; the filter takes the low SET_W and WAY_W bits, and the
  // register block refuses a set or way the filter lacks); its busy flag is sf_clr_busy
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           rg_sf_clr;
  wire [       SF_CLR_SET_W-1:0] rg_sf_clr_set;
  wire [       SF_CLR_WAY_W-1:0] rg_sf_clr_way;
  /* verilator lint_on UNUSEDSIGNAL */
  // Ingress occupancy, credit status and its CCP_TMO events (u_ingress)
  wire [              N_CCP-1:0] ing_flt_tmo;
  wire [              N_CCP-1:0] ing_crd_busy;
  wire                           ing_idle;

  // Bit 0 TRK, bit 1 ING; the others follow the tracker until their units drive them.
  assign rg_st_idle                = {{(HN_STATUS_UNITS_W - 2) {trk_idle}}, ing_idle, trk_idle};
  assign rg_st_sweep_busy          = sf_iso_busy;
  // sf_iso_left has SET_W + 1 bits, at most SWEEP_LEFT_W (SF_SETS <= 4096)
  assign rg_st_sweep_left[SET_W:0] = sf_iso_left;
  generate
    if (SWEEP_LEFT_W > SET_W + 1) begin : g_sweep_left_pad
      assign rg_st_sweep_left[SWEEP_LEFT_W-1:SET_W+1] = {(SWEEP_LEFT_W - SET_W - 1) {1'b0}};
    end
  endgenerate
  assign rg_st_crd_busy = ing_crd_busy;

  ehn_regs #(
    .N_CCP      (N_CCP),
    .N_IOP      (N_IOP),
    .N_MEM      (N_MEM),
    .TRK_DEPTH  (TRK_DEPTH),
    .SF_SETS    (SF_SETS),
    .SF_WAYS    (SF_WAYS),
    .IOP_DATA_W (IOP_DATA_W),
    .PA_W       (PA_W),
    .CCP_RC_MASK(CCP_RC_MASK)
  ) u_regs (
    .apb_pclk         (apb_pclk),
    .apb_rst_n        (apb_rst_n),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_pstrb_i      (apb_pstrb_i),
    .apb_pprot_i      (apb_pprot_i),
    .apb_prdata_o     (apb_prdata_o),
    .apb_pready_o     (apb_pready_o),
    .apb_pslverr_o    (apb_pslverr_o),
    .clk              (clk),
    .rst_n            (core_rst_n),
    .cfg_en_o         (cfg_en),
    .cfg_proto_o      (cfg_proto),
    .cfg_port_class_o (cfg_port_class),
    .cfg_port_weight_o(cfg_port_weight),
    .cfg_tmo_snp_o    (cfg_tmo_snp),
    .cfg_tmo_req_o    (cfg_tmo_req),
    .cfg_tmo_mem_o    (cfg_tmo_mem),
    .cfg_tmo_ing_o    (cfg_tmo_ing),
    .cfg_flt_en_o     (cfg_flt_en),
    .cfg_flt_fatal_o  (cfg_flt_fatal),
    .cfg_iso_auto_o   (cfg_iso_auto),
    .cfg_errinj_kind_o(cfg_errinj_kind),
    .cfg_errinj1_o    (cfg_errinj1),
    .st_idle_i        (rg_st_idle),
    .st_sweep_busy_i  (rg_st_sweep_busy),
    .st_sweep_left_i  (rg_st_sweep_left),
    .st_crd_busy_i    (rg_st_crd_busy),
    .rg_status_clr_o  (rg_status_clr),
    .rg_ovf_clr_o     (rg_ovf_clr),
    .rg_lost_clr_o    (rg_lost_clr),
    .rg_log_clr_o     (rg_log_clr),
    .rg_errinj_wr_o   (rg_errinj_wr),
    .rg_errinj_sel_o  (rg_errinj_sel),
    .rg_errinj_port_o (rg_errinj_port),
    .rg_iso_set_o     (rg_iso_set),
    .rg_iso_clr_o     (rg_iso_clr),
    .rg_port_srst_o   (rg_port_srst),
    .rg_sf_clr_o      (rg_sf_clr),
    .rg_sf_clr_set_o  (rg_sf_clr_set),
    .rg_sf_clr_way_o  (rg_sf_clr_way),
    .st_sf_clr_busy_i (sf_clr_busy),
    .sm_status_i      (sm_status),
    .sm_log0_i        (sm_log0),
    .sm_log1_i        (sm_log1),
    .sm_log2_i        (sm_log2),
    .sm_ovf_i         (sm_ovf),
    .sm_lost_i        (sm_lost),
    .sm_cnt_i         (sm_cnt),
    .sm_errinj_sel_i  (sm_errinj_sel),
    .sm_errinj_port_i (sm_errinj_port),
    .sm_iso_i         (sm_iso)
  );

  // -------------------------------------------------------------------------
  // Safety manager: fault collector, timeouts, injection and isolation
  // -------------------------------------------------------------------------
  // Fault records of every unit, one per source (ehn_sm_src; doc/units/safety.rst, Fault
  // sources and classes). SF_CORR / SF_UNCORR: the snoop filter's event, with the lookup's
  // requester, entry and line when it comes with a lookup result (zero for a scrub report);
  // the protocol engine's act_uncorr is the same lookup one cycle later and is not counted
  // again. REQ_TMO, SNP_TMO, MEM_TMO come from the safety manager's own timeout unit.
  // CCP_TMO: the ingress's ing_flt_tmo_o. DIR_TAG: the snoop filter's lost-tag record (set and
  // way; the line is unknown, so the record's line field carries the set in its low bits).
  // DIR_STATE: besides the owner check of a hit, the protocol engine's recovery of a way
  // whose state code the mode lacks (act_uncorr with act_dir_state, the way's own line).
  wire [    N_CCP-1:0] sm_src_ing_tmo;
  wire                 sm_src_tag_valid;
  wire [FLT_WAY_W-1:0] sm_src_tag_way;
  wire                 sm_src_tag_line_ok;
  wire [   LINE_W-1:0] sm_src_tag_line;

  assign sm_src_ing_tmo            = ing_flt_tmo;
  assign sm_src_tag_valid          = sf_flt_dir_tag;
  // sf_flt_dir_way has WAY_W bits, at most FLT_WAY_W (SF_WAYS <= 16)
  assign sm_src_tag_way[WAY_W-1:0] = sf_flt_dir_way;
  generate
    if (FLT_WAY_W > WAY_W) begin : g_tag_way_pad
      assign sm_src_tag_way[FLT_WAY_W-1:WAY_W] = {(FLT_WAY_W - WAY_W) {1'b0}};
    end
  endgenerate
  assign sm_src_tag_line_ok = 1'b0;
  assign sm_src_tag_line    = {{(LINE_W - SET_W) {1'b0}}, sf_flt_dir_set};

  // Memory interface fault events per memory port
  wire [                 N_MEM-1:0] mi_flt_r_valid;
  wire [N_MEM*MIF_FLT_R_KIND_W-1:0] mi_flt_r_kind;
  wire [        N_MEM*MEM_ID_W-1:0] mi_flt_r_id;
  wire [                 N_MEM-1:0] mi_flt_b_valid;
  wire [N_MEM*MIF_FLT_B_KIND_W-1:0] mi_flt_b_kind;
  wire [          N_MEM*LINE_W-1:0] mi_flt_b_line;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        N_MEM*MEM_ID_W-1:0] mi_flt_b_id;  // the AWID (low line bits), not logged
  wire [    N_MEM*MI_WBB_IDX_W-1:0] mi_flt_b_ent;  // buffer entry of a write event
  wire [                 N_MEM-1:0] mi_flt_b_tmo;  // write ended by the memory timeout
  /* verilator lint_on UNUSEDSIGNAL */

  // Tracker to safety manager: request and memory timer events, entry records
  wire [             TRK_DEPTH-1:0] trk_tmo_req_start;
  wire [             TRK_DEPTH-1:0] trk_tmo_req_stop;
  wire [             TRK_DEPTH-1:0] trk_tmo_mem_start;
  wire [             TRK_DEPTH-1:0] trk_tmo_mem_stop;
  wire [             TRK_DEPTH-1:0] trk_flt_late_mem;  // late R or B after a memory timeout
  wire [       TRK_DEPTH*SRC_W-1:0] trk_ent_src;
  wire [      TRK_DEPTH*LINE_W-1:0] trk_ent_line;

  // Snoop unit to safety manager: snoop timer events, records, illegal-answer record
  wire [             TRK_DEPTH-1:0] snp_tmo_start;
  wire [             TRK_DEPTH-1:0] snp_tmo_stop;
  wire [             TRK_DEPTH-1:0] snp_tmo_now;
  // Direct transfer to safety manager: a forwarded line decided restarts the entry's running
  // snoop timer, so a report and a delivery never meet; a memory line complete in its stream
  // holds the entry's memory timer stopped (memory has answered)
  wire [             TRK_DEPTH-1:0] dtx_tmo_snp_rearm;
  wire [             TRK_DEPTH-1:0] dtx_tmo_mem_arrived;
  // Direct transfer to tracker: a line of the entry committed (no timeout drops it), a DATA
  // of the entry on its requester's link (no isolation drops it)
  wire [             TRK_DEPTH-1:0] dtx_cmt;
  wire [             TRK_DEPTH-1:0] dtx_sent;
  wire [       TRK_DEPTH*SRC_W-1:0] snp_ent_port;
  wire [            CCP_PORT_W-1:0] snp_flt_illegal_port;
  wire [                 TRK_W-1:0] snp_flt_illegal_trk;
  // Ingress: parity-error injection applied, per port; snoop filter: its injection applied
  wire [                 N_CCP-1:0] ing_inj_done;
  wire                              sf_inj_done;
  // Injections on the inbound links (ehn_sm_inj) and at the DIR_STATE check (ehn_sm_src)
  wire [                 N_CCP-1:0] sm_inj_link;
  wire [                 N_MEM-1:0] sm_inj_mem;
  wire [                 N_IOP-1:0] sm_inj_iop;
  wire                              sm_inj_dir;
  wire                              sm_inj_link_done;
  wire                              sm_inj_dir_done;
  wire [                 N_CCP-1:0] inj_crsp_par;
  wire [                 N_CCP-1:0] inj_cdat_cpar;
  wire [      N_MEM*AXI_RESP_W-1:0] inj_mem_rresp;
  wire [                 N_IOP-1:0] inj_iop_arlock;

  ehn_sm_inj #(
    .N_CCP(N_CCP),
    .N_IOP(N_IOP),
    .N_MEM(N_MEM)
  ) u_sm_inj (
    .link_i       (cfg_errinj1[HN_ERRINJ1_LINK_LSB+:ERRINJ_LINK_W]),
    .inj_link_i   (sm_inj_link),
    .inj_mem_i    (sm_inj_mem),
    .inj_iop_i    (sm_inj_iop),
    .crsp_valid_i (ccp_crsp_valid_i),
    .crsp_ready_i (ccp_crsp_ready_o),
    .crsp_opcode_i(ccp_crsp_opcode_i),
    .crsp_par_i   (ccp_crsp_par_i),
    .crsp_par_o   (inj_crsp_par),
    .cdat_valid_i (ccp_cdat_valid_i),
    .cdat_ready_i (ccp_cdat_ready_o),
    .cdat_cpar_i  (ccp_cdat_cpar_i),
    .cdat_cpar_o  (inj_cdat_cpar),
    .mem_rvalid_i (mem_rvalid_i),
    .mem_rready_i (mem_rready_o),
    .mem_rresp_i  (mem_rresp_i),
    .mem_rresp_o  (inj_mem_rresp),
    .iop_arvalid_i(iop_arvalid_i),
    .iop_arready_i(iop_arready_o),
    .iop_arlock_i (iop_arlock_i),
    .iop_arlock_o (inj_iop_arlock),
    .inj_done_o   (sm_inj_link_done)
  );

  ehn_sm_src #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .N_MEM    (N_MEM),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W)
  ) u_sm_src (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .ing_req_parity_i  (ing_flt_req_parity),
    .ing_dat_parity_i  (ing_flt_dat_parity),
    .crsp_parity_i     (crsp_flt_port_parity),
    .pe_err_valid_i    (pe_act_err),
    .pe_err_src_i      (pe_act_src),
    .pe_err_trk_i      (pe_act_trk),
    .pe_err_line_i     (pe_act_line),
    .snp_illegal_i     (snp_flt_illegal),
    .snp_illegal_port_i(snp_flt_illegal_port),
    .snp_illegal_trk_i (snp_flt_illegal_trk),
    .ing_req_illegal_i (ing_flt_req_illegal),
    .ing_dat_illegal_i (ing_flt_dat_illegal),
    .crsp_illegal_i    (crsp_flt_port_illegal),
    .trk_comp_illegal_i(trk_flt_comp),
    .dtx_stray_i       (dtx_stray_valid),
    .dtx_stray_port_i  (dtx_stray_port),
    .sf_corr_i         (sf_flt_corr),
    .sf_uncorr_i       (sf_flt_uncorr),
    .sf_rec_i          (sf_rs_valid),
    .sf_rec_src_i      (sf_rs_src),
    .sf_rec_trk_i      (sf_rs_trk),
    .sf_rec_line_i     (sf_rs_line),
    .mi_r_valid_i      (mi_flt_r_valid),
    .mi_r_kind_i       (mi_flt_r_kind),
    .mi_r_id_i         (mi_flt_r_id),
    .mi_b_valid_i      (mi_flt_b_valid),
    .mi_b_kind_i       (mi_flt_b_kind),
    .mi_b_line_i       (mi_flt_b_line),
    .trk_late_mem_i    (trk_flt_late_mem),
    .ent_line_i        (trk_ent_line),
    .iop_proto_i       (iob_flt_proto | iob_flt_excl),
    .dir_valid_i       (sf_rs_valid & sf_rs_hit & ~sf_rs_rec & ~sf_rs_fence),
    .dir_state_i       (sf_rs_state),
    .dir_owner_i       (sf_rs_owner),
    .dir_sharers_i     (sf_rs_sharers),
    .inj_dir_i         (sm_inj_dir),
    .inj_dir_done_o    (sm_inj_dir_done),
    .dir_trk_i         (sf_rs_trk),
    .dir_line_i        (sf_rs_line),
    .ing_tmo_i         (sm_src_ing_tmo),
    .dir_tag_valid_i   (sm_src_tag_valid),
    .dir_tag_way_i     (sm_src_tag_way),
    .dir_tag_line_ok_i (sm_src_tag_line_ok),
    .dir_tag_line_i    (sm_src_tag_line),
    .dir_code_valid_i  (pe_act_uncorr & pe_act_dir_state),
    .dir_code_trk_i    (pe_act_trk),
    .dir_code_line_i   (pe_act_dir_line),
    .flt_valid_o       (flt_valid),
    .flt_port_o        (flt_port),
    .flt_trk_o         (flt_trk),
    .flt_loc_o         (flt_loc),
    .flt_line_o        (flt_line),
    .flt_num_o         (flt_num),
    .flt_ports_o       (flt_ports)
  );

  // Directory fault event of an uncorrectable lookup (doc/protocol.rst, Directory errors)
  assign flt_dir_valid = pe_act_uncorr;
  assign flt_dir_port  = pe_act_src[CCP_PORT_W-1:0];
  assign flt_dir_trk   = pe_act_trk;
  assign flt_dir_set   = pe_act_line[SET_W-1:0];
  assign flt_dir_way   = pe_act_uncorr_way;

  ehn_sm #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W),
    .N_IOP    (N_IOP),
    .N_MEM    (N_MEM),
    .SF_WAYS  (SF_WAYS)
  ) u_sm (
    .clk              (clk),
    .rst_n            (core_rst_n),
    .flt_valid_i      (flt_valid),
    .flt_port_i       (flt_port),
    .flt_trk_i        (flt_trk),
    .flt_loc_i        (flt_loc),
    .flt_line_i       (flt_line),
    .flt_num_i        (flt_num),
    .flt_ports_i      (flt_ports),
    .cfg_flt_en_i     (cfg_flt_en),
    .cfg_flt_fatal_i  (cfg_flt_fatal),
    .cfg_iso_auto_i   (cfg_iso_auto),
    .cfg_tmo_req_i    (cfg_tmo_req),
    .cfg_tmo_snp_i    (cfg_tmo_snp),
    .cfg_tmo_mem_i    (cfg_tmo_mem),
    .rg_status_clr_i  (rg_status_clr),
    .rg_ovf_clr_i     (rg_ovf_clr),
    .rg_lost_clr_i    (rg_lost_clr),
    .rg_log_clr_i     (rg_log_clr),
    .rg_errinj_wr_i   (rg_errinj_wr),
    .rg_errinj_sel_i  (rg_errinj_sel),
    .rg_errinj_port_i (rg_errinj_port),
    .cfg_errinj_kind_i(cfg_errinj_kind),
    .cfg_errinj1_i    (cfg_errinj1),
    .rg_iso_set_i     (rg_iso_set),
    .rg_iso_clr_i     (rg_iso_clr),
    .sm_status_o      (sm_status),
    .sm_cnt_o         (sm_cnt),
    .sm_log0_o        (sm_log0),
    .sm_log1_o        (sm_log1),
    .sm_log2_o        (sm_log2),
    .sm_ovf_o         (sm_ovf),
    .sm_lost_o        (sm_lost),
    .sm_errinj_sel_o  (sm_errinj_sel),
    .sm_errinj_port_o (sm_errinj_port),
    .sm_iso_o         (sm_iso),
    .irq_fault_o      (irq_fault_o),
    .fault_n_o        (fault_n_o),
    .tmo_req_start_i  (trk_tmo_req_start),
    .tmo_req_stop_i   (trk_tmo_req_stop),
    .tmo_snp_start_i  (snp_tmo_start),
    .tmo_snp_stop_i   (snp_tmo_stop),
    .tmo_mem_start_i  (trk_tmo_mem_start),
    .tmo_mem_stop_i   (trk_tmo_mem_stop),
    .tmo_snp_now_i    (snp_tmo_now),
    .tmo_snp_rearm_i  (dtx_tmo_snp_rearm),
    .tmo_mem_arrived_i(dtx_tmo_mem_arrived),
    .ent_src_i        (trk_ent_src),
    .ent_line_i       (trk_ent_line),
    .ent_snp_port_i   (snp_ent_port),
    .tmo_err_valid_o  (sm_tmo_err_valid),
    .tmo_err_kind_o   (sm_tmo_err_kind),
    .tmo_err_trk_o    (sm_tmo_err_trk),
    .inj_sf_sgl_o     (sm_inj_sf_sgl),
    .inj_sf_dbl_o     (sm_inj_sf_dbl),
    .inj_sf_done_i    (sf_inj_done),
    .inj_ccp_par_o    (sm_inj_ccp_par),
    .inj_ccp_done_i   (ing_inj_done),
    .inj_link_o       (sm_inj_link),
    .inj_mem_o        (sm_inj_mem),
    .inj_iop_o        (sm_inj_iop),
    .inj_dir_o        (sm_inj_dir),
    .inj_ext_done_i   (sm_inj_link_done | sm_inj_dir_done)
  );


  // -------------------------------------------------------------------------
  // Ingress: request queues, arbitration, write-data slots
  // -------------------------------------------------------------------------
  // Ingress recovery: HN_TMO_ING.PERIOD and the per-port soft reset (HN_PORTRST) from the
  // register block; outputs (declared with the register block): ing_flt_tmo (CCP_TMO, source
  // 10, PORT = bit n), ing_crd_busy (HN_CRD_STATUS), ing_idle (HN_STATUS.ING_IDLE).

  ehn_ingress #(
    .N_CCP      (N_CCP),
    .PA_W       (PA_W),
    .REQ_ENTRIES(TRK_REQ_ENTRIES)
  ) u_ingress (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .ccp_req_valid_i   (ccp_req_valid_i),
    .ccp_req_ready_o   (ccp_req_ready_o),
    .ccp_req_opcode_i  (ccp_req_opcode_i),
    .ccp_req_txnid_i   (ccp_req_txnid_i),
    .ccp_req_addr_i    (ccp_req_addr_i),
    .ccp_req_aop_i     (ccp_req_aop_i),
    .ccp_req_asize_i   (ccp_req_asize_i),
    .ccp_req_crd_i     (ccp_req_crd_i),
    .ccp_req_par_i     (ccp_req_par_i),
    .ccp_cdat_valid_i  (ccp_cdat_valid_i),
    .ccp_cdat_ready_o  (ccp_cdat_ready_o),
    .ccp_cdat_opcode_i (ccp_cdat_opcode_i),
    .ccp_cdat_id_i     (ccp_cdat_id_i),
    .ccp_cdat_beat_i   (ccp_cdat_beat_i),
    .ccp_cdat_data_i   (ccp_cdat_data_i),
    .ccp_cdat_be_i     (ccp_cdat_be_i),
    .ccp_cdat_poison_i (ccp_cdat_poison_i),
    .ccp_cdat_dpar_i   (ccp_cdat_dpar_i),
    .ccp_cdat_cpar_i   (inj_cdat_cpar),
    .snp_dat_valid_o   (ing_snp_dat_valid),
    .snp_dat_ready_i   (dtx_sd_ready),
    .snp_dat_opcode_o  (ing_snp_dat_opcode),
    .snp_dat_hid_o     (ing_snp_dat_hid),
    .snp_dat_beat_o    (ing_snp_dat_beat),
    .snp_dat_data_o    (ing_snp_dat_data),
    .snp_dat_poison_o  (ing_snp_dat_poison),
    .iob_req_valid_i   (iob_req_valid),
    .iob_req_ready_o   (ing_iob_req_ready),
    .iob_req_src_i     (iob_req_src),
    .iob_req_opcode_i  (iob_req_opcode),
    .iob_req_txnid_i   (iob_req_txnid),
    .iob_req_addr_i    (iob_req_addr),
    .req_valid_o       (ing_req_valid),
    .req_ready_i       (ing_req_ready),
    .req_src_o         (ing_req_src),
    .req_class_o       (ing_req_class),
    .req_opcode_o      (ing_req_opcode),
    .req_txnid_o       (ing_req_txnid),
    .req_addr_o        (ing_req_addr),
    .req_aop_o         (ing_req_aop),
    .req_asize_o       (ing_req_asize),
    .req_wslot_o       (ing_req_wslot),
    .trk_free_valid_i  (trk_free_valid),
    .trk_free_src_i    (trk_free_src),
    .irsp_valid_o      (ing_irsp_valid),
    .irsp_ready_i      (rspo_irsp_ready),
    .irsp_room2_i      (rspo_irsp_room2),
    .irsp_opcode_o     (ing_irsp_opcode),
    .irsp_txnid_o      (ing_irsp_txnid),
    .irsp_class_o      (ing_irsp_class),
    .wd_rd_port_i      (mi_wd_rd_port),
    .wd_rd_slot_i      (mi_wd_rd_slot),
    .wd_rd_data_o      (ing_wd_rd_data),
    .wd_rd_be_o        (ing_wd_rd_be),
    .wd_rd_poison_o    (ing_wd_rd_poison),
    .wd_rel_mi_valid_i (mi_wd_rel_valid),
    .wd_rel_mi_port_i  (mi_wd_rel_port),
    .wd_rel_mi_slot_i  (mi_wd_rel_slot),
    .wd_rel_trk_valid_i(trk_wd_rel_valid),
    .wd_rel_trk_port_i (trk_wd_rel_port),
    .wd_rel_trk_slot_i (trk_wd_rel_slot),
    .op_wd_port_i      (at_op_wd_port),
    .op_wd_slot_i      (at_op_wd_slot),
    .op_wd_data_o      (ing_op_wd_data),
    .op_wd_poison_o    (ing_op_wd_poison),
    .op_rel_valid_i    (at_op_rel_valid),
    .op_rel_port_i     (at_op_rel_port),
    .op_rel_slot_i     (at_op_rel_slot),
    .cfg_en_i          (cfg_en),
    .cfg_port_class_i  (cfg_port_class),
    .cfg_port_weight_i (cfg_port_weight),
    .flt_parity_o      (ing_flt_parity),
    .flt_illegal_o     (ing_flt_illegal),
    .flt_req_parity_o  (ing_flt_req_parity),
    .flt_req_illegal_o (ing_flt_req_illegal),
    .flt_dat_parity_o  (ing_flt_dat_parity),
    .flt_dat_illegal_o (ing_flt_dat_illegal),
    .iso_i             (sm_iso),
    .inj_ccp_par_i     (sm_inj_ccp_par),
    .inj_done_o        (ing_inj_done),
    .cfg_tmo_ing_i     (cfg_tmo_ing),
    .port_srst_i       (rg_port_srst),
    .irsp_empty_i      (rspo_irsp_empty),
    .ing_flt_tmo_o     (ing_flt_tmo),
    .ing_crd_busy_o    (ing_crd_busy),
    .ing_idle_o        (ing_idle)
  );

  // Client-to-home RSP intake: completions to the tracker, snoop answers (later) to
  // snoop collection.
  ehn_ccp_rsp_in #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_ccp_rsp_in (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .ccp_crsp_valid_i  (ccp_crsp_valid_i),
    .ccp_crsp_ready_o  (ccp_crsp_ready_o),
    .ccp_crsp_opcode_i (ccp_crsp_opcode_i),
    .ccp_crsp_hid_i    (ccp_crsp_hid_i),
    .ccp_crsp_par_i    (inj_crsp_par),
    .comp_valid_o      (crsp_comp_valid),
    .comp_trk_o        (crsp_comp_trk),
    .snp_rsp_valid_o   (crsp_snp_valid),
    .snp_rsp_opcode_o  (crsp_snp_opcode),
    .snp_rsp_trk_o     (crsp_snp_trk),
    .flt_parity_o      (crsp_flt_parity),
    .flt_illegal_o     (crsp_flt_illegal),
    .flt_crsp_parity_o (crsp_flt_port_parity),
    .flt_crsp_illegal_o(crsp_flt_port_illegal)
  );

  // The tracker's responses to I/O sources go to the I/O bridge (routing below, with the
  // bridge); all others to the RSP output.
  wire rspo_rsp_valid;
  wire rspo_ccp_rsp_ready;

  // Home-to-client RSP output: per-port queues and parity
  ehn_ccp_rsp_out #(
    .N_CCP(N_CCP)
  ) u_ccp_rsp_out (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .rsp_valid_i       (rspo_rsp_valid),
    .rsp_ready_o       (rspo_ccp_rsp_ready),
    .rsp_port_i        (trk_rsp_port),
    .rsp_opcode_i      (trk_rsp_opcode),
    .rsp_txnid_i       (trk_rsp_txnid),
    .rsp_hid_i         (trk_rsp_hid),
    .rsp_grant_i       (trk_rsp_grant),
    .rsp_ack_cnt_i     (trk_rsp_ack_cnt),
    .rsp_crd_ret_o     (rspo_rsp_crd_ret),
    .rly_crd_ret_o     (rspo_rly_crd_ret),
    .rly_valid_i       (snp_rly_valid),
    .rly_ready_o       (rspo_rly_ready),
    .rly_port_i        (snp_rly_port),
    .rly_txnid_i       (snp_rly_txnid),
    .rly_hid_i         (snp_rly_hid),
    .irsp_valid_i      (ing_irsp_valid),
    .irsp_ready_o      (rspo_irsp_ready),
    .irsp_room2_o      (rspo_irsp_room2),
    .irsp_empty_o      (rspo_irsp_empty),
    .irsp_opcode_i     (ing_irsp_opcode),
    .irsp_txnid_i      (ing_irsp_txnid),
    .irsp_class_i      (ing_irsp_class),
    .ccp_hrsp_valid_o  (ccp_hrsp_valid_o),
    .ccp_hrsp_ready_i  (ccp_hrsp_ready_i),
    .ccp_hrsp_opcode_o (ccp_hrsp_opcode_o),
    .ccp_hrsp_txnid_o  (ccp_hrsp_txnid_o),
    .ccp_hrsp_hid_o    (ccp_hrsp_hid_o),
    .ccp_hrsp_grant_o  (ccp_hrsp_grant_o),
    .ccp_hrsp_ack_cnt_o(ccp_hrsp_ack_cnt_o),
    .ccp_hrsp_par_o    (ccp_hrsp_par_o)
  );

  // -------------------------------------------------------------------------
  // Transaction tracker
  // -------------------------------------------------------------------------
  // Tracker outputs to units that are wired later (safety manager timeouts and records, the
  // atomic unit's operand capture, the I/O bridge's response and write routing) and their
  // inputs tied so that the tracker behaves as before they are wired: no I/O COMP_ACK, every
  // coherent port's memory reads allowed, ATOMIC entries not waiting for the atomic unit.
  wire                     trk_op_valid;
  wire [        TRK_W-1:0] trk_op_trk;
  wire [   CCP_PORT_W-1:0] trk_op_port;
  wire [    CCP_TXN_W-1:0] trk_op_txnid;
  wire [         PA_W-1:0] trk_op_addr;
  wire [    CCP_AOP_W-1:0] trk_op_aop;
  wire [  CCP_ASIZE_W-1:0] trk_op_asize;
  wire [CCP_WD_SLOT_W-1:0] trk_op_slot;
  wire                     trk_rsp_io;
  wire                     trk_mw_io;
  wire [    CCP_TXN_W-1:0] trk_mw_txnid;
  wire [        N_IOP-1:0] iob_cack_valid;
  wire [  N_IOP*TRK_W-1:0] iob_cack_trk;
  wire [        N_CCP-1:0] dtx_rd_ok;  // driven by direct transfer

  // A tracker write is selected only while the buffer of its memory port has room, so a write
  // waiting for one full port holds no write to another (the memory interface's Stalls).
  wire [        N_MEM-1:0] mi_wr_room;
  wire [    TRK_DEPTH-1:0] mi_mw_blk;

  genvar mw_ent;
  generate
    for (mw_ent = 0; mw_ent < TRK_DEPTH; mw_ent = mw_ent + 1) begin : g_mw_blk
      wire [N_MEM-1:0] port_oh;

      ehn_memif_fold #(
        .N_MEM (N_MEM),
        .LINE_W(LINE_W)
      ) u_fold (
        .line_i   (trk_ent_line[mw_ent*LINE_W+:LINE_W]),
        /* verilator lint_off PINCONNECTEMPTY */
        .port_o   (),
        /* verilator lint_on PINCONNECTEMPTY */
        .port_oh_o(port_oh)
      );

      assign mi_mw_blk[mw_ent] = ~|(port_oh & mi_wr_room);
    end
  endgenerate

  ehn_trk #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .N_MEM    (N_MEM),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W),
    .SF_SETS  (SF_SETS)
  ) u_trk (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .in_valid_i        (ing_req_valid),
    .in_ready_o        (ing_req_ready),
    .in_src_i          (ing_req_src),
    .in_class_i        (ing_req_class),
    .in_opcode_i       (ing_req_opcode),
    .in_txnid_i        (ing_req_txnid),
    .in_addr_i         (ing_req_addr),
    .in_aop_i          (ing_req_aop),
    .in_asize_i        (ing_req_asize),
    .in_wslot_i        (ing_req_wslot),
    .lk_valid_o        (trk_lk_valid),
    .lk_ready_i        (trk_lk_ready),
    .lk_line_o         (trk_lk_line),
    .lk_trk_o          (trk_lk_trk),
    .lk_src_o          (trk_lk_src),
    .lk_class_o        (trk_lk_class),
    .lk_opcode_o       (trk_lk_opcode),
    .lk_txnid_o        (trk_lk_txnid),
    .lk_spec_rd_o      (trk_lk_spec_rd),
    .lk_kill_o         (trk_lk_kill),
    .act_valid_i       (pe_act_valid),
    .act_trk_i         (pe_act_trk),
    .act_data_src_i    (pe_act_data_src),
    .act_mem_rd_i      (pe_act_mem_rd),
    .act_mem_wr_i      (pe_act_mem_wr),
    .act_wr_poison_i   (pe_act_wr_poison),
    .act_wd_drop_i     (pe_act_wd_drop),
    .act_rsp_i         (pe_act_rsp),
    .act_grant_i       (pe_act_grant),
    .act_ack_cnt_i     (pe_act_ack_cnt),
    .act_expect_comp_i (pe_act_expect_comp),
    .act_err_i         (pe_act_err),
    .act_fwd_i         (pe_act_fwd),
    .act_fwd_port_i    (pe_act_fwd_port),
    .act_holder_i      (pe_act_holder),
    .act_inv_mask_i    (pe_act_inv_mask),
    .snp_done_i        (snp_done),
    .dtx_cmt_i         (dtx_cmt),
    .dtx_sent_i        (dtx_sent),
    .act_sf_full_i     (pe_act_sf_full),
    .act_wait_i        (pe_act_wait),
    .act_evict_i       (pe_act_evict),
    .act_set_free_i    (pe_act_set_free),
    .act_again_i       (pe_act_again),
    .act_set_i         (pe_act_line[SET_W-1:0]),
    .ev_valid_i        (sf_ev_valid),
    .ev_line_i         (sf_ev_line),
    .vic_claim_i       (sf_vic_claim),
    .vic_room1_o       (trk_vic_room1),
    .vic_room2_o       (trk_vic_room2),
    .mr_valid_o        (trk_mr_valid),
    .mr_ready_i        (mi_mr_ready),
    .mr_trk_o          (trk_mr_trk),
    .mr_line_o         (trk_mr_line),
    .mw_valid_o        (trk_mw_valid),
    .mw_ready_i        (mi_mw_ready),
    .mw_trk_o          (trk_mw_trk),
    .mw_line_o         (trk_mw_line),
    .mw_port_o         (trk_mw_port),
    .mw_slot_o         (trk_mw_slot),
    .mw_poison_o       (trk_mw_poison),
    .mw_done_valid_i   (mi_mw_done_valid),
    .mw_done_trk_i     (mi_mw_done_trk),
    .mw_blk_i          (mi_mw_blk),
    .rd_done_valid_i   (dtx_rd_done_valid),
    .rd_done_trk_i     (dtx_rd_done_trk),
    .comp_valid_i      (crsp_comp_valid),
    .comp_trk_i        (crsp_comp_trk),
    .wd_rel_valid_o    (trk_wd_rel_valid),
    .wd_rel_port_o     (trk_wd_rel_port),
    .wd_rel_slot_o     (trk_wd_rel_slot),
    .rsp_valid_o       (trk_rsp_valid),
    .rsp_ready_i       (rspo_rsp_ready),
    .rsp_port_o        (trk_rsp_port),
    .rsp_opcode_o      (trk_rsp_opcode),
    .rsp_txnid_o       (trk_rsp_txnid),
    .rsp_hid_o         (trk_rsp_hid),
    .rsp_grant_o       (trk_rsp_grant),
    .rsp_ack_cnt_o     (trk_rsp_ack_cnt),
    .free_valid_o      (trk_free_valid),
    .free_src_o        (trk_free_src),
    .flt_comp_o        (trk_flt_comp),
    .rsp_crd_ret_i     (rspo_rsp_crd_ret),
    .rly_crd_ret_i     (rspo_rly_crd_ret),
    .rly_crd_ok_i      (snp_rly_crd_ok),
    .rsp_stop_o        (trk_rsp_stop),
    .rly_kill_o        (trk_rly_kill),
    .rsp_io_o          (trk_rsp_io),
    .mw_io_o           (trk_mw_io),
    .mw_txnid_o        (trk_mw_txnid),
    .iob_cack_valid_i  (iob_cack_valid),
    .iob_cack_trk_i    (iob_cack_trk),
    .dtx_rd_ok_i       (dtx_rd_ok),
    .op_valid_o        (trk_op_valid),
    .op_trk_o          (trk_op_trk),
    .op_port_o         (trk_op_port),
    .op_txnid_o        (trk_op_txnid),
    .op_addr_o         (trk_op_addr),
    .op_aop_o          (trk_op_aop),
    .op_asize_o        (trk_op_asize),
    .op_slot_o         (trk_op_slot),
    .at_done_valid_i   (at_done_valid),
    .at_done_trk_i     (at_done_trk),
    .sm_tmo_err_valid_i(sm_tmo_err_valid),
    .sm_tmo_err_kind_i (sm_tmo_err_kind),
    .sm_tmo_err_trk_i  (sm_tmo_err_trk),
    .sm_iso_i          (sm_iso),
    .tmo_req_start_o   (trk_tmo_req_start),
    .tmo_req_stop_o    (trk_tmo_req_stop),
    .tmo_mem_start_o   (trk_tmo_mem_start),
    .tmo_mem_stop_o    (trk_tmo_mem_stop),
    .flt_late_mem_o    (trk_flt_late_mem),
    .trk_ent_src_o     (trk_ent_src),
    .trk_ent_line_o    (trk_ent_line),
    .idle_o            (trk_idle)
  );

  // -------------------------------------------------------------------------
  // Snoop filter and protocol engine
  // -------------------------------------------------------------------------
  assign trk_lk_side = {
    trk_lk_trk, trk_lk_src, trk_lk_class, trk_lk_opcode, trk_lk_txnid, trk_lk_spec_rd, trk_lk_line
  };
  assign {sf_rs_trk, sf_rs_src, sf_rs_class, sf_rs_opcode, sf_rs_txnid, sf_rs_spec_rd,
          sf_rs_line} = sf_rs_side;

  ehn_sf #(
    .N_CCP  (N_CCP),
    .SF_SETS(SF_SETS),
    .SF_WAYS(SF_WAYS),
    .PA_W   (PA_W),
    .SIDE_W (SIDE_W)
  ) u_sf (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .lk_valid_i    (sf_lk_valid),
    .lk_ready_o    (sf_lk_ready),
    .lk_line_i     (trk_lk_line),
    .lk_side_i     (trk_lk_side),
    .lk_kill_i     (trk_lk_kill),
    .rs_valid_o    (sf_rs_valid),
    .rs_side_o     (sf_rs_side),
    .rs_hit_o      (sf_rs_hit),
    .rs_way_o      (sf_rs_way),
    .rs_alloc_ok_o (sf_rs_alloc_ok),
    .rs_state_o    (sf_rs_state),
    .rs_owner_o    (sf_rs_owner),
    .rs_sharers_o  (sf_rs_sharers),
    .rs_rec_o      (sf_rs_rec),
    .rs_rec_way_o  (sf_rs_rec_way),
    .rs_rec_live_o (sf_rs_rec_live),
    .rs_rec_hit_o  (sf_rs_rec_hit),
    .rs_rec_tag_o  (sf_rs_rec_tag),
    .rs_rec_state_o(sf_rs_rec_state),
    .rs_fence_o    (sf_rs_fence),
    .rs_vic_ok_o   (sf_rs_vic_ok),
    .rs_busy_any_o (sf_rs_busy_any),
    .up_valid_i    (pe_up_valid),
    .up_way_i      (pe_up_way),
    .up_state_i    (pe_up_state),
    .up_owner_i    (pe_up_owner),
    .up_sharers_i  (pe_up_sharers),
    .up_evict_i    (pe_up_evict),
    .up_recover_i  (pe_up_recover),
    .ev_valid_o    (sf_ev_valid),
    .ev_line_o     (sf_ev_line),
    .flt_corr_o    (sf_flt_corr),
    .flt_uncorr_o  (sf_flt_uncorr),
    .inj_sf_sgl_i  (sm_inj_sf_sgl),
    .inj_sf_dbl_i  (sm_inj_sf_dbl),
    .inj_way_i     (cfg_errinj1[HN_ERRINJ1_WAY_LSB+:WAY_W]),
    .inj_tag_i     (cfg_errinj1[HN_ERRINJ1_WORD_LSB+:ERRINJ_WORD_W] == ERRINJ_WORD_TAG),
    .inj_st_i      (cfg_errinj1[HN_ERRINJ1_WORD_LSB+:ERRINJ_WORD_W] == ERRINJ_WORD_STATE),
    .sf_inj_done_o (sf_inj_done),
    .iso_i         (sm_iso),
    .vic_room2_i   (trk_vic_room2),
    .vic_claim_o   (sf_vic_claim),
    .cfg_proto_i   (cfg_proto),
    .flt_dir_tag_o (sf_flt_dir_tag),
    .flt_dir_set_o (sf_flt_dir_set),
    .flt_dir_way_o (sf_flt_dir_way),
    .clr_valid_i   (rg_sf_clr),
    .clr_set_i     (rg_sf_clr_set[SET_W-1:0]),
    .clr_way_i     (rg_sf_clr_way[WAY_W-1:0]),
    .clr_busy_o    (sf_clr_busy),
    .sf_iso_busy_o (sf_iso_busy),
    .sf_iso_left_o (sf_iso_left)
  );

  ehn_pe #(
    .PA_W     (PA_W),
    .N_CCP    (N_CCP),
    .SF_WAYS  (SF_WAYS),
    .TRK_DEPTH(TRK_DEPTH),
    .SF_SETS  (SF_SETS)
  ) u_pe (
    .clk              (clk),
    .rst_n            (core_rst_n),
    .cfg_proto_i      (cfg_proto),
    .rs_valid_i       (sf_rs_valid),
    .rs_hit_i         (sf_rs_hit),
    .rs_way_i         (sf_rs_way),
    .rs_alloc_ok_i    (sf_rs_alloc_ok),
    .rs_state_i       (sf_rs_state),
    .rs_owner_i       (sf_rs_owner),
    .rs_sharers_i     (sf_rs_sharers),
    .rs_rec_i         (sf_rs_rec),
    .rs_trk_i         (sf_rs_trk),
    .rs_src_i         (sf_rs_src),
    .rs_class_i       (sf_rs_class),
    .rs_opcode_i      (sf_rs_opcode),
    .rs_txnid_i       (sf_rs_txnid),
    .rs_spec_rd_i     (sf_rs_spec_rd),
    .rs_line_i        (sf_rs_line),
    .up_valid_o       (pe_up_valid),
    .up_way_o         (pe_up_way),
    .up_state_o       (pe_up_state),
    .up_owner_o       (pe_up_owner),
    .up_sharers_o     (pe_up_sharers),
    .act_valid_o      (pe_act_valid),
    .act_trk_o        (pe_act_trk),
    .act_src_o        (pe_act_src),
    .act_txnid_o      (pe_act_txnid),
    .act_data_src_o   (pe_act_data_src),
    .act_spec_rd_o    (pe_act_spec_rd),
    .act_line_o       (pe_act_line),
    .act_mem_rd_o     (pe_act_mem_rd),
    .act_mem_wr_o     (pe_act_mem_wr),
    .act_wd_drop_o    (pe_act_wd_drop),
    .act_rsp_o        (pe_act_rsp),
    .act_grant_o      (pe_act_grant),
    .act_ack_cnt_o    (pe_act_ack_cnt),
    .act_expect_comp_o(pe_act_expect_comp),
    .act_fwd_o        (pe_act_fwd),
    .act_fwd_port_o   (pe_act_fwd_port),
    .act_inv_mask_o   (pe_act_inv_mask),
    .act_snp_wb_o     (pe_act_snp_wb),
    .act_fwd_clean_o  (pe_act_fwd_clean),
    .act_err_o        (pe_act_err),
    .act_uncorr_o     (pe_act_uncorr),
    .act_sf_full_o    (pe_act_sf_full),
    .act_wait_o       (pe_act_wait),
    .act_evict_o      (pe_act_evict),
    .act_set_free_o   (pe_act_set_free),
    .up_evict_o       (pe_up_evict),
    .rs_vic_ok_i      (sf_rs_vic_ok),
    .rs_busy_any_i    (sf_rs_busy_any),
    .rs_rec_way_i     (sf_rs_rec_way),
    .rs_rec_live_i    (sf_rs_rec_live),
    .rs_rec_hit_i     (sf_rs_rec_hit),
    .rs_rec_tag_i     (sf_rs_rec_tag),
    .rs_rec_state_i   (sf_rs_rec_state),
    .rs_fence_i       (sf_rs_fence),
    .act_uncorr_way_o (pe_act_uncorr_way),
    .act_dir_state_o  (pe_act_dir_state),
    .act_dir_line_o   (pe_act_dir_line),
    .act_again_o      (pe_act_again),
    .act_holder_o     (pe_act_holder),
    .vic_room1_i      (trk_vic_room1),
    .vic_room2_i      (trk_vic_room2),
    .cfg_port_class_i (cfg_port_class),
    .act_wr_poison_o  (pe_act_wr_poison),
    .up_recover_o     (pe_up_recover)
  );

  // -------------------------------------------------------------------------
  // Memory interface
  // -------------------------------------------------------------------------
  // The fault events (mi_flt_r_*, mi_flt_b_*, declared with the safety manager) go to the
  // safety manager's record stage.
  wire [        N_MEM-1:0] mi_md_last;
  // Read of an I/O PutV's line from the I/O bridge: select in the write handshake cycle,
  // line and byte enables from the bridge's RAM one cycle later
  wire                     mi_io_rd_valid;
  wire [   CCP_PORT_W-1:0] mi_io_rd_port;
  wire [    CCP_TXN_W-1:0] mi_io_rd_txnid;
  wire [   EHN_LINE_W-1:0] iob_wd_rd_data;
  wire [EHN_LINE_BE_W-1:0] iob_wd_rd_be;

  // The tracker's one read path, folded onto the memory interface's per-port read inputs
  ehn_memif_fold #(
    .N_MEM (N_MEM),
    .LINE_W(LINE_W)
  ) u_mr_fold (
    .line_i   (trk_mr_line),
    /* verilator lint_off PINCONNECTEMPTY */
    .port_o   (),
    /* verilator lint_on PINCONNECTEMPTY */
    .port_oh_o(mi_mr_sel)
  );

  assign mi_mr_ready = |(mi_mr_sel & mi_mr_port_ready);

  ehn_memif #(
    .N_CCP    (N_CCP),
    .N_MEM    (N_MEM),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W),
    .WBB_DEPTH(MI_WBB_DEPTH)
  ) u_memif (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .rd_valid_i     ({N_MEM{trk_mr_valid}} & mi_mr_sel),
    .rd_ready_o     (mi_mr_port_ready),
    .rd_trk_i       ({N_MEM{trk_mr_trk}}),
    .rd_line_i      ({N_MEM{trk_mr_line}}),
    .wr_valid_i     (trk_mw_valid),
    .wr_ready_o     (mi_mw_ready),
    .wr_room_o      (mi_wr_room),
    .wr_trk_i       (trk_mw_trk),
    .wr_line_i      (trk_mw_line),
    .wr_port_i      (trk_mw_port),
    .wr_slot_i      (trk_mw_slot),
    .wr_io_i        (trk_mw_io),
    .wr_txnid_i     (trk_mw_txnid),
    .wr_poison_i    (trk_mw_poison),
    .wd_rd_port_o   (mi_wd_rd_port),
    .wd_rd_slot_o   (mi_wd_rd_slot),
    .wd_rd_data_i   (ing_wd_rd_data),
    .wd_rd_be_i     (ing_wd_rd_be),
    .wd_rd_poison_i (ing_wd_rd_poison),
    .wd_rel_valid_o (mi_wd_rel_valid),
    .wd_rel_port_o  (mi_wd_rel_port),
    .wd_rel_slot_o  (mi_wd_rel_slot),
    .io_rd_valid_o  (mi_io_rd_valid),
    .io_rd_port_o   (mi_io_rd_port),
    .io_rd_txnid_o  (mi_io_rd_txnid),
    .io_rd_data_i   (iob_wd_rd_data),
    .io_rd_be_i     (iob_wd_rd_be),
    .wr_done_valid_o(mi_mw_done_valid),
    .wr_done_trk_o  (mi_mw_done_trk),
    .md_valid_o     (mi_md_valid),
    .md_ready_i     (dtx_md_ready),
    .md_trk_o       (mi_md_trk),
    .md_beat_o      (mi_md_beat),
    .md_last_o      (mi_md_last),
    .md_data_o      (mi_md_data),
    .md_poison_o    (mi_md_poison),
    .mem_awid_o     (mem_awid_o),
    .mem_awaddr_o   (mem_awaddr_o),
    .mem_awlen_o    (mem_awlen_o),
    .mem_awsize_o   (mem_awsize_o),
    .mem_awburst_o  (mem_awburst_o),
    .mem_awlock_o   (mem_awlock_o),
    .mem_awcache_o  (mem_awcache_o),
    .mem_awprot_o   (mem_awprot_o),
    .mem_awqos_o    (mem_awqos_o),
    .mem_awuser_o   (mem_awuser_o),
    .mem_awvalid_o  (mem_awvalid_o),
    .mem_awready_i  (mem_awready_i),
    .mem_wdata_o    (mem_wdata_o),
    .mem_wstrb_o    (mem_wstrb_o),
    .mem_wlast_o    (mem_wlast_o),
    .mem_wvalid_o   (mem_wvalid_o),
    .mem_wready_i   (mem_wready_i),
    .mem_bid_i      (mem_bid_i),
    .mem_bresp_i    (mem_bresp_i),
    .mem_bvalid_i   (mem_bvalid_i),
    .mem_bready_o   (mem_bready_o),
    .mem_arid_o     (mem_arid_o),
    .mem_araddr_o   (mem_araddr_o),
    .mem_arlen_o    (mem_arlen_o),
    .mem_arsize_o   (mem_arsize_o),
    .mem_arburst_o  (mem_arburst_o),
    .mem_arlock_o   (mem_arlock_o),
    .mem_arcache_o  (mem_arcache_o),
    .mem_arprot_o   (mem_arprot_o),
    .mem_arqos_o    (mem_arqos_o),
    .mem_arvalid_o  (mem_arvalid_o),
    .mem_arready_i  (mem_arready_i),
    .mem_rid_i      (mem_rid_i),
    .mem_rdata_i    (mem_rdata_i),
    .mem_rresp_i    (inj_mem_rresp),
    .mem_rlast_i    (mem_rlast_i),
    .mem_rvalid_i   (mem_rvalid_i),
    .mem_rready_o   (mem_rready_o),
    .swb_valid_i    (dtx_swb_valid),
    .swb_ready_o    (mi_swb_ready),
    .swb_trk_i      (dtx_swb_trk),
    .swb_line_i     (dtx_swb_line),
    .swb_data_i     (dtx_swb_data),
    .swb_poison_i   (dtx_swb_poison),
    .wb_valid_i     (at_wb_valid),
    .wb_ready_o     (mi_wb_ready),
    .wb_trk_i       (at_wb_trk),
    .wb_line_i      (at_wb_line),
    .wb_data_i      (at_wb_data),
    .wb_poison_i    (at_wb_poison),
    .flt_mem_resp_o (mi_flt_mem_resp),
    .flt_r_valid_o  (mi_flt_r_valid),
    .flt_r_kind_o   (mi_flt_r_kind),
    .flt_r_id_o     (mi_flt_r_id),
    .flt_b_valid_o  (mi_flt_b_valid),
    .flt_b_kind_o   (mi_flt_b_kind),
    .flt_b_id_o     (mi_flt_b_id),
    .flt_b_line_o   (mi_flt_b_line),
    .flt_b_ent_o    (mi_flt_b_ent),
    .flt_b_tmo_o    (mi_flt_b_tmo),
    .cfg_tmo_mem_i  (cfg_tmo_mem)
  );

  // -------------------------------------------------------------------------
  // Direct transfer: memory data to the requester's DAT link
  // -------------------------------------------------------------------------
  // Outputs for the atomic unit (line input and old-line return, wired to u_atomic) and the
  // I/O bridge (its users wire them).
  wire                            at_ln_valid;
  wire [               TRK_W-1:0] at_ln_trk;
  wire [          EHN_LINE_W-1:0] at_ln_data;
  wire                            at_ln_poison;
  wire                            at_rt_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               N_IOP-1:0] iod_valid;
  wire [     N_IOP*CCP_TXN_W-1:0] iod_txnid;
  wire [     N_IOP*CCP_HID_W-1:0] iod_hid;
  wire [N_IOP*EHN_BEAT_IDX_W-1:0] iod_beat;
  wire [    N_IOP*EHN_BEAT_W-1:0] iod_data;
  wire [               N_IOP-1:0] iod_poison;
  wire [               N_IOP-1:0] iod_err;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_dtx #(
    .PA_W     (PA_W),
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .N_MEM    (N_MEM),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_dtx (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .act_valid_i       (pe_act_valid),
    .act_trk_i         (pe_act_trk),
    .act_src_i         (pe_act_src),
    .act_txnid_i       (pe_act_txnid),
    .act_data_src_i    (pe_act_data_src),
    .act_spec_rd_i     (pe_act_spec_rd),
    .act_line_i        (pe_act_line),
    .act_fwd_i         (pe_act_fwd),
    .act_snp_wb_i      (pe_act_snp_wb),
    .act_mem_rd_i      (pe_act_mem_rd),
    .act_rsp_i         (pe_act_rsp),
    .act_grant_i       (pe_act_grant),
    .act_ack_cnt_i     (pe_act_ack_cnt),
    .act_fwd_port_i    (pe_act_fwd_port),
    .act_fwd_clean_i   (pe_act_fwd_clean),
    .act_io_full_i     (iob_fl_full),
    // Back-invalidation recalls: not issued until the tracker's victim flow drives them
    .mr_valid_i        (trk_mr_valid),
    .mr_ready_i        (mi_mr_ready),
    .mr_trk_i          (trk_mr_trk),
    .dtx_rd_ok_o       (dtx_rd_ok),
    .tmo_valid_i       (sm_tmo_err_valid),
    .tmo_kind_i        (sm_tmo_err_kind),
    .tmo_trk_i         (sm_tmo_err_trk),
    .iso_i             (sm_iso),
    .snp_busy_i        (snp_busy),
    .snp_ans_ok_i      (snp_ans_ok),
    .md_valid_i        (mi_md_valid),
    .md_ready_o        (dtx_md_ready),
    .md_trk_i          (mi_md_trk),
    .md_beat_i         (mi_md_beat),
    .md_last_i         (mi_md_last),
    .md_data_i         (mi_md_data),
    .md_poison_i       (mi_md_poison),
    .sd_valid_i        (ing_snp_dat_valid),
    .sd_ready_o        (dtx_sd_ready),
    .sd_opcode_i       (ing_snp_dat_opcode),
    .sd_hid_i          (ing_snp_dat_hid),
    .sd_beat_i         (ing_snp_dat_beat),
    .sd_data_i         (ing_snp_dat_data),
    .sd_poison_i       (ing_snp_dat_poison),
    .swb_valid_o       (dtx_swb_valid),
    .swb_ready_i       (mi_swb_ready),
    .swb_trk_o         (dtx_swb_trk),
    .swb_line_o        (dtx_swb_line),
    .swb_data_o        (dtx_swb_data),
    .swb_poison_o      (dtx_swb_poison),
    .fwd_done_valid_o  (dtx_fwd_done_valid),
    .fwd_done_trk_o    (dtx_fwd_done_trk),
    .rd_done_valid_o   (dtx_rd_done_valid),
    .rd_done_trk_o     (dtx_rd_done_trk),
    .stray_valid_o     (dtx_stray_valid),
    .stray_port_o      (dtx_stray_port),
    .ans_port_o        (dtx_ans_port),
    .ans_trk_o         (dtx_ans_trk),
    .tmo_snp_rearm_o   (dtx_tmo_snp_rearm),
    .tmo_mem_arrived_o (dtx_tmo_mem_arrived),
    .cmt_o             (dtx_cmt),
    .sent_o            (dtx_sent),
    .at_ln_valid_o     (at_ln_valid),
    .at_ln_ready_i     (at_ln_ready),
    .at_ln_trk_o       (at_ln_trk),
    .at_ln_data_o      (at_ln_data),
    .at_ln_poison_o    (at_ln_poison),
    .at_rt_valid_i     (at_rt_valid),
    .at_rt_ready_o     (at_rt_ready),
    .at_rt_trk_i       (at_rt_trk),
    .at_rt_port_i      (at_rt_port),
    .at_rt_txnid_i     (at_rt_txnid),
    .at_rt_data_i      (at_rt_data),
    .at_rt_poison_i    (at_rt_poison),
    .iod_valid_o       (iod_valid),
    .iod_txnid_o       (iod_txnid),
    .iod_hid_o         (iod_hid),
    .iod_beat_o        (iod_beat),
    .iod_data_o        (iod_data),
    .iod_poison_o      (iod_poison),
    .iod_err_o         (iod_err),
    .ccp_hdat_valid_o  (ccp_hdat_valid_o),
    .ccp_hdat_ready_i  (ccp_hdat_ready_i),
    .ccp_hdat_opcode_o (ccp_hdat_opcode_o),
    .ccp_hdat_txnid_o  (ccp_hdat_txnid_o),
    .ccp_hdat_hid_o    (ccp_hdat_hid_o),
    .ccp_hdat_grant_o  (ccp_hdat_grant_o),
    .ccp_hdat_ack_cnt_o(ccp_hdat_ack_cnt_o),
    .ccp_hdat_beat_o   (ccp_hdat_beat_o),
    .ccp_hdat_data_o   (ccp_hdat_data_o),
    .ccp_hdat_poison_o (ccp_hdat_poison_o),
    .ccp_hdat_err_o    (ccp_hdat_err_o),
    .ccp_hdat_dpar_o   (ccp_hdat_dpar_o),
    .ccp_hdat_cpar_o   (ccp_hdat_cpar_o)
  );

  // -------------------------------------------------------------------------
  // Atomic unit: operand capture at the ATOMIC's admission, the line after every holder was
  // invalidated, compute, write-back of the result line, old line back to the requester
  // -------------------------------------------------------------------------
  // The capture event and the done pulse are the tracker's (wires next to u_trk), the line
  // input and the old-line return direct transfer's (wires next to u_dtx).
  ehn_atomic #(
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W)
  ) u_atomic (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .op_valid_i    (trk_op_valid),
    .op_trk_i      (trk_op_trk),
    .op_port_i     (trk_op_port),
    .op_txnid_i    (trk_op_txnid),
    .op_addr_i     (trk_op_addr),
    .op_aop_i      (trk_op_aop),
    .op_asize_i    (trk_op_asize),
    .op_slot_i     (trk_op_slot),
    .op_wd_port_o  (at_op_wd_port),
    .op_wd_slot_o  (at_op_wd_slot),
    .op_wd_data_i  (ing_op_wd_data),
    .op_wd_poison_i(ing_op_wd_poison),
    .op_rel_valid_o(at_op_rel_valid),
    .op_rel_port_o (at_op_rel_port),
    .op_rel_slot_o (at_op_rel_slot),
    .ln_valid_i    (at_ln_valid),
    .ln_ready_o    (at_ln_ready),
    .ln_trk_i      (at_ln_trk),
    .ln_data_i     (at_ln_data),
    .ln_poison_i   (at_ln_poison),
    .wb_valid_o    (at_wb_valid),
    .wb_ready_i    (mi_wb_ready),
    .wb_trk_o      (at_wb_trk),
    .wb_line_o     (at_wb_line),
    .wb_data_o     (at_wb_data),
    .wb_poison_o   (at_wb_poison),
    .rt_valid_o    (at_rt_valid),
    .rt_ready_i    (at_rt_ready),
    .rt_trk_o      (at_rt_trk),
    .rt_port_o     (at_rt_port),
    .rt_txnid_o    (at_rt_txnid),
    .rt_data_o     (at_rt_data),
    .rt_poison_o   (at_rt_poison),
    .done_valid_o  (at_done_valid),
    .done_trk_o    (at_done_trk)
  );

  // -------------------------------------------------------------------------
  // Snoop issue and collection
  // -------------------------------------------------------------------------
  ehn_snp #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W)
  ) u_snp (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .act_valid_i       (pe_act_valid),
    .act_trk_i         (pe_act_trk),
    .act_src_i         (pe_act_src),
    .act_txnid_i       (pe_act_txnid),
    .act_line_i        (pe_act_line),
    .act_fwd_i         (pe_act_fwd),
    .act_fwd_port_i    (pe_act_fwd_port),
    .act_inv_mask_i    (pe_act_inv_mask),
    .act_rsp_i         (pe_act_rsp),
    .act_ack_cnt_i     (pe_act_ack_cnt),
    .ccp_snp_valid_o   (ccp_snp_valid_o),
    .ccp_snp_ready_i   (ccp_snp_ready_i),
    .ccp_snp_opcode_o  (ccp_snp_opcode_o),
    .ccp_snp_hid_o     (ccp_snp_hid_o),
    .ccp_snp_addr_o    (ccp_snp_addr_o),
    .ccp_snp_par_o     (ccp_snp_par_o),
    .snp_rsp_valid_i   (crsp_snp_valid),
    .snp_rsp_opcode_i  (crsp_snp_opcode),
    .snp_rsp_trk_i     (crsp_snp_trk),
    .fwd_done_valid_i  (dtx_fwd_done_valid),
    .fwd_done_trk_i    (dtx_fwd_done_trk),
    .ans_port_i        (dtx_ans_port),
    .ans_trk_i         (dtx_ans_trk),
    .ans_ok_o          (snp_ans_ok),
    .rly_valid_o       (snp_rly_valid),
    .rly_ready_i       (rspo_rly_ready),
    .rly_crd_ret_i     (rspo_rly_crd_ret),
    .rly_crd_ok_o      (snp_rly_crd_ok),
    .rly_stop_i        (trk_rsp_stop),
    .rly_kill_i        (trk_rly_kill),
    .rly_port_o        (snp_rly_port),
    .rly_txnid_o       (snp_rly_txnid),
    .rly_hid_o         (snp_rly_hid),
    .done_o            (snp_done),
    .busy_o            (snp_busy),
    .iso_i             (sm_iso),
    .tmo_err_valid_i   (sm_tmo_err_valid),
    .tmo_err_kind_i    (sm_tmo_err_kind),
    .tmo_err_trk_i     (sm_tmo_err_trk),
    .tmo_start_o       (snp_tmo_start),
    .tmo_stop_o        (snp_tmo_stop),
    .tmo_now_o         (snp_tmo_now),
    .ent_port_o        (snp_ent_port),
    .flt_illegal_o     (snp_flt_illegal),
    .flt_illegal_port_o(snp_flt_illegal_port),
    .flt_illegal_trk_o (snp_flt_illegal_trk)
  );

  // Each port's snoop queue holds a snoop of every tracker entry, so a lookup never waits for
  // snoop space (doc/units/snoop.rst). The filter (and its scrubber, which takes the slots
  // without a lookup) sees exactly the lookups the tracker counts as taken.
  assign trk_lk_ready = sf_lk_ready;
  assign sf_lk_valid  = trk_lk_valid;

  // -------------------------------------------------------------------------
  // I/O coherence bridge: AXI4 slave ports, GetV / PutV line requests
  // -------------------------------------------------------------------------
  // The bridge's fault events are ORed into FLT_IOP_PROTO. GetV line data comes from direct
  // transfer's iod_* streams; its COMP_ACK events go to the tracker's iob_cack intake.
  wire             iob_req_full;
  wire [N_IOP-1:0] iob_dat_ready;
  wire             iob_hrsp_valid;
  wire             iob_hrsp_ready;

  // A response to an I/O source goes to the bridge, which is always ready and returns no
  // response credit; the response output sees only the others.
  assign iob_hrsp_valid = trk_rsp_valid && trk_rsp_io;
  assign rspo_rsp_valid = trk_rsp_valid && !trk_rsp_io;
  assign rspo_rsp_ready = trk_rsp_io || rspo_ccp_rsp_ready;

  ehn_iob #(
    .N_IOP     (N_IOP),
    .IOP_DATA_W(IOP_DATA_W),
    .IOP_ID_W  (IOP_ID_W),
    .IOP_ADDR_W(IOP_ADDR_W),
    .PA_W      (PA_W),
    .TRK_DEPTH (TRK_DEPTH)
  ) u_iob (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .iop_awid_i      (iop_awid_i),
    .iop_awaddr_i    (iop_awaddr_i),
    .iop_awlen_i     (iop_awlen_i),
    .iop_awsize_i    (iop_awsize_i),
    .iop_awburst_i   (iop_awburst_i),
    .iop_awlock_i    (iop_awlock_i),
    .iop_awcache_i   (iop_awcache_i),
    .iop_awprot_i    (iop_awprot_i),
    .iop_awqos_i     (iop_awqos_i),
    .iop_awvalid_i   (iop_awvalid_i),
    .iop_awready_o   (iop_awready_o),
    .iop_wdata_i     (iop_wdata_i),
    .iop_wstrb_i     (iop_wstrb_i),
    .iop_wlast_i     (iop_wlast_i),
    .iop_wvalid_i    (iop_wvalid_i),
    .iop_wready_o    (iop_wready_o),
    .iop_bid_o       (iop_bid_o),
    .iop_bresp_o     (iop_bresp_o),
    .iop_bvalid_o    (iop_bvalid_o),
    .iop_bready_i    (iop_bready_i),
    .iop_arid_i      (iop_arid_i),
    .iop_araddr_i    (iop_araddr_i),
    .iop_arlen_i     (iop_arlen_i),
    .iop_arsize_i    (iop_arsize_i),
    .iop_arburst_i   (iop_arburst_i),
    .iop_arlock_i    (inj_iop_arlock),
    .iop_arcache_i   (iop_arcache_i),
    .iop_arprot_i    (iop_arprot_i),
    .iop_arqos_i     (iop_arqos_i),
    .iop_arvalid_i   (iop_arvalid_i),
    .iop_arready_o   (iop_arready_o),
    .iop_rid_o       (iop_rid_o),
    .iop_rdata_o     (iop_rdata_o),
    .iop_rresp_o     (iop_rresp_o),
    .iop_rlast_o     (iop_rlast_o),
    .iop_rvalid_o    (iop_rvalid_o),
    .iop_rready_i    (iop_rready_i),
    .iob_req_valid_o (iob_req_valid),
    .iob_req_ready_i (ing_iob_req_ready),
    .iob_req_src_o   (iob_req_src),
    .iob_req_opcode_o(iob_req_opcode),
    .iob_req_txnid_o (iob_req_txnid),
    .iob_req_addr_o  (iob_req_addr),
    .iob_req_full_o  (iob_req_full),
    .dat_valid_i     (iod_valid),
    .dat_ready_o     (iob_dat_ready),
    .dat_txnid_i     (iod_txnid),
    .dat_hid_i       (iod_hid),
    .dat_beat_i      (iod_beat),
    .dat_data_i      (iod_data),
    .dat_poison_i    (iod_poison),
    .dat_err_i       (iod_err),
    .cack_valid_o    (iob_cack_valid),
    .cack_trk_o      (iob_cack_trk),
    .hrsp_valid_i    (iob_hrsp_valid),
    .hrsp_ready_o    (iob_hrsp_ready),
    .hrsp_port_i     (trk_rsp_port),
    .hrsp_opcode_i   (trk_rsp_opcode),
    .hrsp_txnid_i    (trk_rsp_txnid),
    .wd_rd_valid_i   (mi_io_rd_valid),
    .wd_rd_port_i    (mi_io_rd_port),
    .wd_rd_txnid_i   (mi_io_rd_txnid),
    .wd_rd_data_o    (iob_wd_rd_data),
    .wd_rd_be_o      (iob_wd_rd_be),
    .fl_src_i        (pe_act_src),
    .fl_txnid_i      (pe_act_txnid),
    .fl_full_o       (iob_fl_full),
    .flt_proto_o     (iob_flt_proto),
    .flt_excl_o      (iob_flt_excl)
  );

  // The bridge's ready outputs are constant 1 (the home never waits for it). The full-line
  // flag of the merged request is not taken: direct transfer asks the bridge (fl_*) at the
  // PutV's protocol action instead.
  wire iob_top_unused;
  assign iob_top_unused = ^{iob_dat_ready, iob_hrsp_ready, iob_req_full};

  // Signals whose consumers are not built yet: the receivers of the safety manager's
  // timeout, injection and isolation requests, the directory fault events (the protocol
  // engine's act_uncorr with its kind and line, the snoop filter's DIR_TAG) and the snoop
  // filter's clear and sweep status, which the register block and the fault collector take
  // at integration. Collected here so that lint reports every other unused signal.
  wire top_unused_not_built;
  assign top_unused_not_built = ^{flt_dir_valid, flt_dir_port, flt_dir_trk, flt_dir_set,
                                  flt_dir_way, ing_flt_parity, ing_flt_illegal,
                                  crsp_flt_parity, crsp_flt_illegal, mi_flt_mem_resp};

endmodule
