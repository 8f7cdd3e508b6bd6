// ehn_tb: simulation wrapper of ehn_top for the cocotb/pyuvm testbench (not synthesized).
// It splits every per-port vector of ehn_top into per-port signals inside generate blocks
// (g_ccp[n], g_iop[i], g_mem[m]) so that each Python agent writes only its own port's signals
// and never a part of a shared vector. Signals the testbench drives are regs with no driver
// in this file; the ones ehn_top drives are wires. Names inside g_mem[m] and g_iop[i] follow
// cocotbext-axi's prefix convention (mem_arvalid, iop_awaddr, ...).
// ccp_fire[6*n +: 6] = {cdat, hdat, crsp, hrsp, snp, req} valid & ready of coherent port n:
// the Python side reads this one vector per clock and decodes payloads only where a transfer
// happens. No logic is added to any path: every connection is a plain assignment.
// Latency: none. Handshakes: those of ehn_top, unchanged.

module ehn_tb (
  clk,
  rst_n,
  apb_pclk,
  apb_presetn,
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_pstrb,
  apb_pprot,
  apb_prdata,
  apb_pready,
  apb_pslverr,
  irq_fault,
  fault_n,
  ccp_fire
);

  // -------------------------------------------------------------------------
  // Parameters: those of ehn_top, passed through unchanged
  // -------------------------------------------------------------------------
  parameter N_CCP = 8;
  parameter N_IOP = 4;
  parameter N_MEM = 2;
  parameter TRK_DEPTH = 128;
  parameter SF_SETS = 2048;
  parameter SF_WAYS = 16;
  parameter IOP_DATA_W = 128;
  parameter IOP_ID_W = 4;
  parameter PA_W = 40;
  parameter IOP_ADDR_W = 48;
  parameter [N_CCP-1:0] CCP_RC_MASK = {N_CCP{1'b0}};

  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"

  localparam IOP_STRB_W = IOP_DATA_W / 8;
  localparam CCP_LINKS = 6;  // req, snp, hrsp, crsp, hdat, cdat
  localparam APB_PROT_W = 3;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // APB4 register port
  input wire apb_pclk;
  input wire apb_presetn;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [REG_ADDR_W-1:0] apb_paddr;
  input wire [REG_DATA_W-1:0] apb_pwdata;
  input wire [REG_DATA_W/8-1:0] apb_pstrb;
  input wire [APB_PROT_W-1:0] apb_pprot;
  output wire [REG_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  // Fault outputs
  output wire irq_fault;
  output wire fault_n;
  // Transfer flags of every coherent-port link
  output wire [N_CCP*CCP_LINKS-1:0] ccp_fire;

  // -------------------------------------------------------------------------
  // Packed vectors of ehn_top
  // -------------------------------------------------------------------------
  wire [               N_CCP-1:0] ccp_req_valid;
  wire [               N_CCP-1:0] ccp_req_ready;
  wire [ N_CCP*CCP_REQ_OPC_W-1:0] ccp_req_opcode;
  wire [     N_CCP*CCP_TXN_W-1:0] ccp_req_txnid;
  wire [          N_CCP*PA_W-1:0] ccp_req_addr;
  wire [     N_CCP*CCP_AOP_W-1:0] ccp_req_aop;
  wire [   N_CCP*CCP_ASIZE_W-1:0] ccp_req_asize;
  wire [               N_CCP-1:0] ccp_req_crd;
  wire [               N_CCP-1:0] ccp_req_par;
  wire [               N_CCP-1:0] ccp_snp_valid;
  wire [               N_CCP-1:0] ccp_snp_ready;
  wire [ N_CCP*CCP_SNP_OPC_W-1:0] ccp_snp_opcode;
  wire [     N_CCP*CCP_HID_W-1:0] ccp_snp_hid;
  wire [          N_CCP*PA_W-1:0] ccp_snp_addr;
  wire [               N_CCP-1:0] ccp_snp_par;
  wire [               N_CCP-1:0] ccp_hrsp_valid;
  wire [               N_CCP-1:0] ccp_hrsp_ready;
  wire [ N_CCP*CCP_RSP_OPC_W-1:0] ccp_hrsp_opcode;
  wire [     N_CCP*CCP_TXN_W-1:0] ccp_hrsp_txnid;
  wire [     N_CCP*CCP_HID_W-1:0] ccp_hrsp_hid;
  wire [   N_CCP*CCP_GRANT_W-1:0] ccp_hrsp_grant;
  wire [     N_CCP*CCP_ACK_W-1:0] ccp_hrsp_ack_cnt;
  wire [               N_CCP-1:0] ccp_hrsp_par;
  wire [               N_CCP-1:0] ccp_crsp_valid;
  wire [               N_CCP-1:0] ccp_crsp_ready;
  wire [ N_CCP*CCP_RSP_OPC_W-1:0] ccp_crsp_opcode;
  wire [     N_CCP*CCP_HID_W-1:0] ccp_crsp_hid;
  wire [               N_CCP-1:0] ccp_crsp_par;
  wire [               N_CCP-1:0] ccp_hdat_valid;
  wire [               N_CCP-1:0] ccp_hdat_ready;
  wire [ N_CCP*CCP_DAT_OPC_W-1:0] ccp_hdat_opcode;
  wire [     N_CCP*CCP_TXN_W-1:0] ccp_hdat_txnid;
  wire [     N_CCP*CCP_HID_W-1:0] ccp_hdat_hid;
  wire [   N_CCP*CCP_GRANT_W-1:0] ccp_hdat_grant;
  wire [     N_CCP*CCP_ACK_W-1:0] ccp_hdat_ack_cnt;
  wire [N_CCP*EHN_BEAT_IDX_W-1:0] ccp_hdat_beat;
  wire [    N_CCP*EHN_BEAT_W-1:0] ccp_hdat_data;
  wire [               N_CCP-1:0] ccp_hdat_poison;
  wire [               N_CCP-1:0] ccp_hdat_err;
  wire [ N_CCP*EHN_DAT_PAR_W-1:0] ccp_hdat_dpar;
  wire [               N_CCP-1:0] ccp_hdat_cpar;
  wire [               N_CCP-1:0] ccp_cdat_valid;
  wire [               N_CCP-1:0] ccp_cdat_ready;
  wire [ N_CCP*CCP_DAT_OPC_W-1:0] ccp_cdat_opcode;
  wire [     N_CCP*CCP_HID_W-1:0] ccp_cdat_id;
  wire [N_CCP*EHN_BEAT_IDX_W-1:0] ccp_cdat_beat;
  wire [    N_CCP*EHN_BEAT_W-1:0] ccp_cdat_data;
  wire [ N_CCP*EHN_BEAT_BE_W-1:0] ccp_cdat_be;
  wire [               N_CCP-1:0] ccp_cdat_poison;
  wire [ N_CCP*EHN_DAT_PAR_W-1:0] ccp_cdat_dpar;
  wire [               N_CCP-1:0] ccp_cdat_cpar;

  wire [      N_IOP*IOP_ID_W-1:0] dut_iop_awid;
  wire [    N_IOP*IOP_ADDR_W-1:0] dut_iop_awaddr;
  wire [     N_IOP*AXI_LEN_W-1:0] dut_iop_awlen;
  wire [    N_IOP*AXI_SIZE_W-1:0] dut_iop_awsize;
  wire [   N_IOP*AXI_BURST_W-1:0] dut_iop_awburst;
  wire [               N_IOP-1:0] dut_iop_awlock;
  wire [   N_IOP*AXI_CACHE_W-1:0] dut_iop_awcache;
  wire [    N_IOP*AXI_PROT_W-1:0] dut_iop_awprot;
  wire [     N_IOP*AXI_QOS_W-1:0] dut_iop_awqos;
  wire [               N_IOP-1:0] dut_iop_awvalid;
  wire [               N_IOP-1:0] dut_iop_awready;
  wire [    N_IOP*IOP_DATA_W-1:0] dut_iop_wdata;
  wire [    N_IOP*IOP_STRB_W-1:0] dut_iop_wstrb;
  wire [               N_IOP-1:0] dut_iop_wlast;
  wire [               N_IOP-1:0] dut_iop_wvalid;
  wire [               N_IOP-1:0] dut_iop_wready;
  wire [      N_IOP*IOP_ID_W-1:0] dut_iop_bid;
  wire [    N_IOP*AXI_RESP_W-1:0] dut_iop_bresp;
  wire [               N_IOP-1:0] dut_iop_bvalid;
  wire [               N_IOP-1:0] dut_iop_bready;
  wire [      N_IOP*IOP_ID_W-1:0] dut_iop_arid;
  wire [    N_IOP*IOP_ADDR_W-1:0] dut_iop_araddr;
  wire [     N_IOP*AXI_LEN_W-1:0] dut_iop_arlen;
  wire [    N_IOP*AXI_SIZE_W-1:0] dut_iop_arsize;
  wire [   N_IOP*AXI_BURST_W-1:0] dut_iop_arburst;
  wire [               N_IOP-1:0] dut_iop_arlock;
  wire [   N_IOP*AXI_CACHE_W-1:0] dut_iop_arcache;
  wire [    N_IOP*AXI_PROT_W-1:0] dut_iop_arprot;
  wire [     N_IOP*AXI_QOS_W-1:0] dut_iop_arqos;
  wire [               N_IOP-1:0] dut_iop_arvalid;
  wire [               N_IOP-1:0] dut_iop_arready;
  wire [      N_IOP*IOP_ID_W-1:0] dut_iop_rid;
  wire [    N_IOP*IOP_DATA_W-1:0] dut_iop_rdata;
  wire [    N_IOP*AXI_RESP_W-1:0] dut_iop_rresp;
  wire [               N_IOP-1:0] dut_iop_rlast;
  wire [               N_IOP-1:0] dut_iop_rvalid;
  wire [               N_IOP-1:0] dut_iop_rready;

  wire [      N_MEM*MEM_ID_W-1:0] dut_mem_awid;
  wire [          N_MEM*PA_W-1:0] dut_mem_awaddr;
  wire [     N_MEM*AXI_LEN_W-1:0] dut_mem_awlen;
  wire [    N_MEM*AXI_SIZE_W-1:0] dut_mem_awsize;
  wire [   N_MEM*AXI_BURST_W-1:0] dut_mem_awburst;
  wire [               N_MEM-1:0] dut_mem_awlock;
  wire [   N_MEM*AXI_CACHE_W-1:0] dut_mem_awcache;
  wire [    N_MEM*AXI_PROT_W-1:0] dut_mem_awprot;
  wire [     N_MEM*AXI_QOS_W-1:0] dut_mem_awqos;
  wire [  N_MEM*MEM_AWUSER_W-1:0] dut_mem_awuser;
  wire [               N_MEM-1:0] dut_mem_awvalid;
  wire [               N_MEM-1:0] dut_mem_awready;
  wire [    N_MEM*EHN_BEAT_W-1:0] dut_mem_wdata;
  wire [ N_MEM*EHN_BEAT_BE_W-1:0] dut_mem_wstrb;
  wire [               N_MEM-1:0] dut_mem_wlast;
  wire [               N_MEM-1:0] dut_mem_wvalid;
  wire [               N_MEM-1:0] dut_mem_wready;
  wire [      N_MEM*MEM_ID_W-1:0] dut_mem_bid;
  wire [    N_MEM*AXI_RESP_W-1:0] dut_mem_bresp;
  wire [               N_MEM-1:0] dut_mem_bvalid;
  wire [               N_MEM-1:0] dut_mem_bready;
  wire [      N_MEM*MEM_ID_W-1:0] dut_mem_arid;
  wire [          N_MEM*PA_W-1:0] dut_mem_araddr;
  wire [     N_MEM*AXI_LEN_W-1:0] dut_mem_arlen;
  wire [    N_MEM*AXI_SIZE_W-1:0] dut_mem_arsize;
  wire [   N_MEM*AXI_BURST_W-1:0] dut_mem_arburst;
  wire [               N_MEM-1:0] dut_mem_arlock;
  wire [   N_MEM*AXI_CACHE_W-1:0] dut_mem_arcache;
  wire [    N_MEM*AXI_PROT_W-1:0] dut_mem_arprot;
  wire [     N_MEM*AXI_QOS_W-1:0] dut_mem_arqos;
  wire [               N_MEM-1:0] dut_mem_arvalid;
  wire [               N_MEM-1:0] dut_mem_arready;
  wire [      N_MEM*MEM_ID_W-1:0] dut_mem_rid;
  wire [    N_MEM*EHN_BEAT_W-1:0] dut_mem_rdata;
  wire [    N_MEM*AXI_RESP_W-1:0] dut_mem_rresp;
  wire [               N_MEM-1:0] dut_mem_rlast;
  wire [               N_MEM-1:0] dut_mem_rvalid;
  wire [               N_MEM-1:0] dut_mem_rready;

  // -------------------------------------------------------------------------
  // Coherent ports: per-port signals
  // -------------------------------------------------------------------------
  genvar n;
  generate
    for (n = 0; n < N_CCP; n = n + 1) begin : g_ccp
      // REQ, client to home
      reg                       req_valid;
      wire                      req_ready;
      reg  [ CCP_REQ_OPC_W-1:0] req_opcode;
      reg  [     CCP_TXN_W-1:0] req_txnid;
      reg  [          PA_W-1:0] req_addr;
      reg  [     CCP_AOP_W-1:0] req_aop;
      reg  [   CCP_ASIZE_W-1:0] req_asize;
      reg                       req_crd;
      reg                       req_par;
      // SNP, home to client
      wire                      snp_valid;
      reg                       snp_ready;
      wire [ CCP_SNP_OPC_W-1:0] snp_opcode;
      wire [     CCP_HID_W-1:0] snp_hid;
      wire [          PA_W-1:0] snp_addr;
      wire                      snp_par;
      // RSP, home to client
      wire                      hrsp_valid;
      reg                       hrsp_ready;
      wire [ CCP_RSP_OPC_W-1:0] hrsp_opcode;
      wire [     CCP_TXN_W-1:0] hrsp_txnid;
      wire [     CCP_HID_W-1:0] hrsp_hid;
      wire [   CCP_GRANT_W-1:0] hrsp_grant;
      wire [     CCP_ACK_W-1:0] hrsp_ack_cnt;
      wire                      hrsp_par;
      // RSP, client to home
      reg                       crsp_valid;
      wire                      crsp_ready;
      reg  [ CCP_RSP_OPC_W-1:0] crsp_opcode;
      reg  [     CCP_HID_W-1:0] crsp_hid;
      reg                       crsp_par;
      // DAT, home to client
      wire                      hdat_valid;
      reg                       hdat_ready;
      wire [ CCP_DAT_OPC_W-1:0] hdat_opcode;
      wire [     CCP_TXN_W-1:0] hdat_txnid;
      wire [     CCP_HID_W-1:0] hdat_hid;
      wire [   CCP_GRANT_W-1:0] hdat_grant;
      wire [     CCP_ACK_W-1:0] hdat_ack_cnt;
      wire [EHN_BEAT_IDX_W-1:0] hdat_beat;
      wire [    EHN_BEAT_W-1:0] hdat_data;
      wire                      hdat_poison;
      wire                      hdat_err;
      wire [ EHN_DAT_PAR_W-1:0] hdat_dpar;
      wire                      hdat_cpar;
      // DAT, client to home
      reg                       cdat_valid;
      wire                      cdat_ready;
      reg  [ CCP_DAT_OPC_W-1:0] cdat_opcode;
      reg  [     CCP_HID_W-1:0] cdat_id;
      reg  [EHN_BEAT_IDX_W-1:0] cdat_beat;
      reg  [    EHN_BEAT_W-1:0] cdat_data;
      reg  [ EHN_BEAT_BE_W-1:0] cdat_be;
      reg                       cdat_poison;
      reg  [ EHN_DAT_PAR_W-1:0] cdat_dpar;
      reg                       cdat_cpar;

      assign ccp_req_valid[n]                               = req_valid;
      assign req_ready                                      = ccp_req_ready[n];
      assign ccp_req_opcode[n*CCP_REQ_OPC_W+:CCP_REQ_OPC_W] = req_opcode;
      assign ccp_req_txnid[n*CCP_TXN_W+:CCP_TXN_W]          = req_txnid;
      assign ccp_req_addr[n*PA_W+:PA_W]                     = req_addr;
      assign ccp_req_aop[n*CCP_AOP_W+:CCP_AOP_W]            = req_aop;
      assign ccp_req_asize[n*CCP_ASIZE_W+:CCP_ASIZE_W]      = req_asize;
      // Sent-with-credit bit: 0 until a client driver that resends with credits drives it
      // (a zero bit leaves the REQ parity unchanged).
      initial req_crd = 1'b0;
      assign ccp_req_crd[n] = req_crd;
      assign ccp_req_par[n] = req_par;

      assign snp_valid = ccp_snp_valid[n];
      assign ccp_snp_ready[n] = snp_ready;
      assign snp_opcode = ccp_snp_opcode[n*CCP_SNP_OPC_W+:CCP_SNP_OPC_W];
      assign snp_hid = ccp_snp_hid[n*CCP_HID_W+:CCP_HID_W];
      assign snp_addr = ccp_snp_addr[n*PA_W+:PA_W];
      assign snp_par = ccp_snp_par[n];

      assign hrsp_valid = ccp_hrsp_valid[n];
      assign ccp_hrsp_ready[n] = hrsp_ready;
      assign hrsp_opcode = ccp_hrsp_opcode[n*CCP_RSP_OPC_W+:CCP_RSP_OPC_W];
      assign hrsp_txnid = ccp_hrsp_txnid[n*CCP_TXN_W+:CCP_TXN_W];
      assign hrsp_hid = ccp_hrsp_hid[n*CCP_HID_W+:CCP_HID_W];
      assign hrsp_grant = ccp_hrsp_grant[n*CCP_GRANT_W+:CCP_GRANT_W];
      assign hrsp_ack_cnt = ccp_hrsp_ack_cnt[n*CCP_ACK_W+:CCP_ACK_W];
      assign hrsp_par = ccp_hrsp_par[n];

      assign ccp_crsp_valid[n] = crsp_valid;
      assign crsp_ready = ccp_crsp_ready[n];
      assign ccp_crsp_opcode[n*CCP_RSP_OPC_W+:CCP_RSP_OPC_W] = crsp_opcode;
      assign ccp_crsp_hid[n*CCP_HID_W+:CCP_HID_W] = crsp_hid;
      assign ccp_crsp_par[n] = crsp_par;

      assign hdat_valid = ccp_hdat_valid[n];
      assign ccp_hdat_ready[n] = hdat_ready;
      assign hdat_opcode = ccp_hdat_opcode[n*CCP_DAT_OPC_W+:CCP_DAT_OPC_W];
      assign hdat_txnid = ccp_hdat_txnid[n*CCP_TXN_W+:CCP_TXN_W];
      assign hdat_hid = ccp_hdat_hid[n*CCP_HID_W+:CCP_HID_W];
      assign hdat_grant = ccp_hdat_grant[n*CCP_GRANT_W+:CCP_GRANT_W];
      assign hdat_ack_cnt = ccp_hdat_ack_cnt[n*CCP_ACK_W+:CCP_ACK_W];
      assign hdat_beat = ccp_hdat_beat[n*EHN_BEAT_IDX_W+:EHN_BEAT_IDX_W];
      assign hdat_data = ccp_hdat_data[n*EHN_BEAT_W+:EHN_BEAT_W];
      assign hdat_poison = ccp_hdat_poison[n];
      assign hdat_err = ccp_hdat_err[n];
      assign hdat_dpar = ccp_hdat_dpar[n*EHN_DAT_PAR_W+:EHN_DAT_PAR_W];
      assign hdat_cpar = ccp_hdat_cpar[n];

      assign ccp_cdat_valid[n] = cdat_valid;
      assign cdat_ready = ccp_cdat_ready[n];
      assign ccp_cdat_opcode[n*CCP_DAT_OPC_W+:CCP_DAT_OPC_W] = cdat_opcode;
      assign ccp_cdat_id[n*CCP_HID_W+:CCP_HID_W] = cdat_id;
      assign ccp_cdat_beat[n*EHN_BEAT_IDX_W+:EHN_BEAT_IDX_W] = cdat_beat;
      assign ccp_cdat_data[n*EHN_BEAT_W+:EHN_BEAT_W] = cdat_data;
      assign ccp_cdat_be[n*EHN_BEAT_BE_W+:EHN_BEAT_BE_W] = cdat_be;
      assign ccp_cdat_poison[n] = cdat_poison;
      assign ccp_cdat_dpar[n*EHN_DAT_PAR_W+:EHN_DAT_PAR_W] = cdat_dpar;
      assign ccp_cdat_cpar[n] = cdat_cpar;

      assign ccp_fire[n*CCP_LINKS+:CCP_LINKS] = {
        cdat_valid & cdat_ready,
        hdat_valid & hdat_ready,
        crsp_valid & crsp_ready,
        hrsp_valid & hrsp_ready,
        snp_valid & snp_ready,
        req_valid & req_ready
      };
    end
  endgenerate

  // -------------------------------------------------------------------------
  // I/O ports: per-port signals (AXI4 slave side of ehn_top)
  // -------------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < N_IOP; i = i + 1) begin : g_iop
      reg  [   IOP_ID_W-1:0] iop_awid;
      reg  [ IOP_ADDR_W-1:0] iop_awaddr;
      reg  [  AXI_LEN_W-1:0] iop_awlen;
      reg  [ AXI_SIZE_W-1:0] iop_awsize;
      reg  [AXI_BURST_W-1:0] iop_awburst;
      reg                    iop_awlock;
      reg  [AXI_CACHE_W-1:0] iop_awcache;
      reg  [ AXI_PROT_W-1:0] iop_awprot;
      reg  [  AXI_QOS_W-1:0] iop_awqos;
      reg                    iop_awvalid;
      wire                   iop_awready;
      reg  [ IOP_DATA_W-1:0] iop_wdata;
      reg  [ IOP_STRB_W-1:0] iop_wstrb;
      reg                    iop_wlast;
      reg                    iop_wvalid;
      wire                   iop_wready;
      wire [   IOP_ID_W-1:0] iop_bid;
      wire [ AXI_RESP_W-1:0] iop_bresp;
      wire                   iop_bvalid;
      reg                    iop_bready;
      reg  [   IOP_ID_W-1:0] iop_arid;
      reg  [ IOP_ADDR_W-1:0] iop_araddr;
      reg  [  AXI_LEN_W-1:0] iop_arlen;
      reg  [ AXI_SIZE_W-1:0] iop_arsize;
      reg  [AXI_BURST_W-1:0] iop_arburst;
      reg                    iop_arlock;
      reg  [AXI_CACHE_W-1:0] iop_arcache;
      reg  [ AXI_PROT_W-1:0] iop_arprot;
      reg  [  AXI_QOS_W-1:0] iop_arqos;
      reg                    iop_arvalid;
      wire                   iop_arready;
      wire [   IOP_ID_W-1:0] iop_rid;
      wire [ IOP_DATA_W-1:0] iop_rdata;
      wire [ AXI_RESP_W-1:0] iop_rresp;
      wire                   iop_rlast;
      wire                   iop_rvalid;
      reg                    iop_rready;

      assign dut_iop_awid[i*IOP_ID_W+:IOP_ID_W]          = iop_awid;
      assign dut_iop_awaddr[i*IOP_ADDR_W+:IOP_ADDR_W]    = iop_awaddr;
      assign dut_iop_awlen[i*AXI_LEN_W+:AXI_LEN_W]       = iop_awlen;
      assign dut_iop_awsize[i*AXI_SIZE_W+:AXI_SIZE_W]    = iop_awsize;
      assign dut_iop_awburst[i*AXI_BURST_W+:AXI_BURST_W] = iop_awburst;
      assign dut_iop_awlock[i]                           = iop_awlock;
      assign dut_iop_awcache[i*AXI_CACHE_W+:AXI_CACHE_W] = iop_awcache;
      assign dut_iop_awprot[i*AXI_PROT_W+:AXI_PROT_W]    = iop_awprot;
      assign dut_iop_awqos[i*AXI_QOS_W+:AXI_QOS_W]       = iop_awqos;
      assign dut_iop_awvalid[i]                          = iop_awvalid;
      assign iop_awready                                 = dut_iop_awready[i];
      assign dut_iop_wdata[i*IOP_DATA_W+:IOP_DATA_W]     = iop_wdata;
      assign dut_iop_wstrb[i*IOP_STRB_W+:IOP_STRB_W]     = iop_wstrb;
      assign dut_iop_wlast[i]                            = iop_wlast;
      assign dut_iop_wvalid[i]                           = iop_wvalid;
      assign iop_wready                                  = dut_iop_wready[i];
      assign iop_bid                                     = dut_iop_bid[i*IOP_ID_W+:IOP_ID_W];
      assign iop_bresp                                   = dut_iop_bresp[i*AXI_RESP_W+:AXI_RESP_W];
      assign iop_bvalid                                  = dut_iop_bvalid[i];
      assign dut_iop_bready[i]                           = iop_bready;
      assign dut_iop_arid[i*IOP_ID_W+:IOP_ID_W]          = iop_arid;
      assign dut_iop_araddr[i*IOP_ADDR_W+:IOP_ADDR_W]    = iop_araddr;
      assign dut_iop_arlen[i*AXI_LEN_W+:AXI_LEN_W]       = iop_arlen;
      assign dut_iop_arsize[i*AXI_SIZE_W+:AXI_SIZE_W]    = iop_arsize;
      assign dut_iop_arburst[i*AXI_BURST_W+:AXI_BURST_W] = iop_arburst;
      assign dut_iop_arlock[i]                           = iop_arlock;
      assign dut_iop_arcache[i*AXI_CACHE_W+:AXI_CACHE_W] = iop_arcache;
      assign dut_iop_arprot[i*AXI_PROT_W+:AXI_PROT_W]    = iop_arprot;
      assign dut_iop_arqos[i*AXI_QOS_W+:AXI_QOS_W]       = iop_arqos;
      assign dut_iop_arvalid[i]                          = iop_arvalid;
      assign iop_arready                                 = dut_iop_arready[i];
      assign iop_rid                                     = dut_iop_rid[i*IOP_ID_W+:IOP_ID_W];
      assign iop_rdata                                   = dut_iop_rdata[i*IOP_DATA_W+:IOP_DATA_W];
      assign iop_rresp                                   = dut_iop_rresp[i*AXI_RESP_W+:AXI_RESP_W];
      assign iop_rlast                                   = dut_iop_rlast[i];
      assign iop_rvalid                                  = dut_iop_rvalid[i];
      assign dut_iop_rready[i]                           = iop_rready;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Memory ports: per-port signals (AXI4 master side of ehn_top)
  // -------------------------------------------------------------------------
  genvar m;
  generate
    for (m = 0; m < N_MEM; m = m + 1) begin : g_mem
      wire [     MEM_ID_W-1:0] mem_awid;
      wire [         PA_W-1:0] mem_awaddr;
      wire [    AXI_LEN_W-1:0] mem_awlen;
      wire [   AXI_SIZE_W-1:0] mem_awsize;
      wire [  AXI_BURST_W-1:0] mem_awburst;
      wire                     mem_awlock;
      wire [  AXI_CACHE_W-1:0] mem_awcache;
      wire [   AXI_PROT_W-1:0] mem_awprot;
      wire [    AXI_QOS_W-1:0] mem_awqos;
      wire [ MEM_AWUSER_W-1:0] mem_awuser;
      wire                     mem_awvalid;
      reg                      mem_awready;
      wire [   EHN_BEAT_W-1:0] mem_wdata;
      wire [EHN_BEAT_BE_W-1:0] mem_wstrb;
      wire                     mem_wlast;
      wire                     mem_wvalid;
      reg                      mem_wready;
      reg  [     MEM_ID_W-1:0] mem_bid;
      reg  [   AXI_RESP_W-1:0] mem_bresp;
      reg                      mem_bvalid;
      wire                     mem_bready;
      wire [     MEM_ID_W-1:0] mem_arid;
      wire [         PA_W-1:0] mem_araddr;
      wire [    AXI_LEN_W-1:0] mem_arlen;
      wire [   AXI_SIZE_W-1:0] mem_arsize;
      wire [  AXI_BURST_W-1:0] mem_arburst;
      wire                     mem_arlock;
      wire [  AXI_CACHE_W-1:0] mem_arcache;
      wire [   AXI_PROT_W-1:0] mem_arprot;
      wire [    AXI_QOS_W-1:0] mem_arqos;
      wire                     mem_arvalid;
      reg                      mem_arready;
      reg  [     MEM_ID_W-1:0] mem_rid;
      reg  [   EHN_BEAT_W-1:0] mem_rdata;
      reg  [   AXI_RESP_W-1:0] mem_rresp;
      reg                      mem_rlast;
      reg                      mem_rvalid;
      wire                     mem_rready;

      assign mem_awid = dut_mem_awid[m*MEM_ID_W+:MEM_ID_W];
      assign mem_awaddr = dut_mem_awaddr[m*PA_W+:PA_W];
      assign mem_awlen = dut_mem_awlen[m*AXI_LEN_W+:AXI_LEN_W];
      assign mem_awsize = dut_mem_awsize[m*AXI_SIZE_W+:AXI_SIZE_W];
      assign mem_awburst = dut_mem_awburst[m*AXI_BURST_W+:AXI_BURST_W];
      assign mem_awlock = dut_mem_awlock[m];
      assign mem_awcache = dut_mem_awcache[m*AXI_CACHE_W+:AXI_CACHE_W];
      assign mem_awprot = dut_mem_awprot[m*AXI_PROT_W+:AXI_PROT_W];
      assign mem_awqos = dut_mem_awqos[m*AXI_QOS_W+:AXI_QOS_W];
      assign mem_awuser = dut_mem_awuser[m*MEM_AWUSER_W+:MEM_AWUSER_W];
      assign mem_awvalid = dut_mem_awvalid[m];
      assign dut_mem_awready[m] = mem_awready;
      assign mem_wdata = dut_mem_wdata[m*EHN_BEAT_W+:EHN_BEAT_W];
      assign mem_wstrb = dut_mem_wstrb[m*EHN_BEAT_BE_W+:EHN_BEAT_BE_W];
      assign mem_wlast = dut_mem_wlast[m];
      assign mem_wvalid = dut_mem_wvalid[m];
      assign dut_mem_wready[m] = mem_wready;
      assign dut_mem_bid[m*MEM_ID_W+:MEM_ID_W] = mem_bid;
      assign dut_mem_bresp[m*AXI_RESP_W+:AXI_RESP_W] = mem_bresp;
      assign dut_mem_bvalid[m] = mem_bvalid;
      assign mem_bready = dut_mem_bready[m];
      assign mem_arid = dut_mem_arid[m*MEM_ID_W+:MEM_ID_W];
      assign mem_araddr = dut_mem_araddr[m*PA_W+:PA_W];
      assign mem_arlen = dut_mem_arlen[m*AXI_LEN_W+:AXI_LEN_W];
      assign mem_arsize = dut_mem_arsize[m*AXI_SIZE_W+:AXI_SIZE_W];
      assign mem_arburst = dut_mem_arburst[m*AXI_BURST_W+:AXI_BURST_W];
      assign mem_arlock = dut_mem_arlock[m];
      assign mem_arcache = dut_mem_arcache[m*AXI_CACHE_W+:AXI_CACHE_W];
      assign mem_arprot = dut_mem_arprot[m*AXI_PROT_W+:AXI_PROT_W];
      assign mem_arqos = dut_mem_arqos[m*AXI_QOS_W+:AXI_QOS_W];
      assign mem_arvalid = dut_mem_arvalid[m];
      assign dut_mem_arready[m] = mem_arready;
      assign dut_mem_rid[m*MEM_ID_W+:MEM_ID_W] = mem_rid;
      assign dut_mem_rdata[m*EHN_BEAT_W+:EHN_BEAT_W] = mem_rdata;
      assign dut_mem_rresp[m*AXI_RESP_W+:AXI_RESP_W] = mem_rresp;
      assign dut_mem_rlast[m] = mem_rlast;
      assign dut_mem_rvalid[m] = mem_rvalid;
      assign mem_rready = dut_mem_rready[m];
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Design under test
  // -------------------------------------------------------------------------
  ehn_top #(
    .N_CCP      (N_CCP),
    .N_IOP      (N_IOP),
    .N_MEM      (N_MEM),
    .TRK_DEPTH  (TRK_DEPTH),
    .SF_SETS    (SF_SETS),
    .SF_WAYS    (SF_WAYS),
    .IOP_DATA_W (IOP_DATA_W),
    .IOP_ID_W   (IOP_ID_W),
    .PA_W       (PA_W),
    .IOP_ADDR_W (IOP_ADDR_W),
    .CCP_RC_MASK(CCP_RC_MASK)
  ) u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .test_mode_i       (1'b0),
    .ccp_req_valid_i   (ccp_req_valid),
    .ccp_req_ready_o   (ccp_req_ready),
    .ccp_req_opcode_i  (ccp_req_opcode),
    .ccp_req_txnid_i   (ccp_req_txnid),
    .ccp_req_addr_i    (ccp_req_addr),
    .ccp_req_aop_i     (ccp_req_aop),
    .ccp_req_asize_i   (ccp_req_asize),
    .ccp_req_crd_i     (ccp_req_crd),
    .ccp_req_par_i     (ccp_req_par),
    .ccp_snp_valid_o   (ccp_snp_valid),
    .ccp_snp_ready_i   (ccp_snp_ready),
    .ccp_snp_opcode_o  (ccp_snp_opcode),
    .ccp_snp_hid_o     (ccp_snp_hid),
    .ccp_snp_addr_o    (ccp_snp_addr),
    .ccp_snp_par_o     (ccp_snp_par),
    .ccp_hrsp_valid_o  (ccp_hrsp_valid),
    .ccp_hrsp_ready_i  (ccp_hrsp_ready),
    .ccp_hrsp_opcode_o (ccp_hrsp_opcode),
    .ccp_hrsp_txnid_o  (ccp_hrsp_txnid),
    .ccp_hrsp_hid_o    (ccp_hrsp_hid),
    .ccp_hrsp_grant_o  (ccp_hrsp_grant),
    .ccp_hrsp_ack_cnt_o(ccp_hrsp_ack_cnt),
    .ccp_hrsp_par_o    (ccp_hrsp_par),
    .ccp_crsp_valid_i  (ccp_crsp_valid),
    .ccp_crsp_ready_o  (ccp_crsp_ready),
    .ccp_crsp_opcode_i (ccp_crsp_opcode),
    .ccp_crsp_hid_i    (ccp_crsp_hid),
    .ccp_crsp_par_i    (ccp_crsp_par),
    .ccp_hdat_valid_o  (ccp_hdat_valid),
    .ccp_hdat_ready_i  (ccp_hdat_ready),
    .ccp_hdat_opcode_o (ccp_hdat_opcode),
    .ccp_hdat_txnid_o  (ccp_hdat_txnid),
    .ccp_hdat_hid_o    (ccp_hdat_hid),
    .ccp_hdat_grant_o  (ccp_hdat_grant),
    .ccp_hdat_ack_cnt_o(ccp_hdat_ack_cnt),
    .ccp_hdat_beat_o   (ccp_hdat_beat),
    .ccp_hdat_data_o   (ccp_hdat_data),
    .ccp_hdat_poison_o (ccp_hdat_poison),
    .ccp_hdat_err_o    (ccp_hdat_err),
    .ccp_hdat_dpar_o   (ccp_hdat_dpar),
    .ccp_hdat_cpar_o   (ccp_hdat_cpar),
    .ccp_cdat_valid_i  (ccp_cdat_valid),
    .ccp_cdat_ready_o  (ccp_cdat_ready),
    .ccp_cdat_opcode_i (ccp_cdat_opcode),
    .ccp_cdat_id_i     (ccp_cdat_id),
    .ccp_cdat_beat_i   (ccp_cdat_beat),
    .ccp_cdat_data_i   (ccp_cdat_data),
    .ccp_cdat_be_i     (ccp_cdat_be),
    .ccp_cdat_poison_i (ccp_cdat_poison),
    .ccp_cdat_dpar_i   (ccp_cdat_dpar),
    .ccp_cdat_cpar_i   (ccp_cdat_cpar),
    .iop_awid_i        (dut_iop_awid),
    .iop_awaddr_i      (dut_iop_awaddr),
    .iop_awlen_i       (dut_iop_awlen),
    .iop_awsize_i      (dut_iop_awsize),
    .iop_awburst_i     (dut_iop_awburst),
    .iop_awlock_i      (dut_iop_awlock),
    .iop_awcache_i     (dut_iop_awcache),
    .iop_awprot_i      (dut_iop_awprot),
    .iop_awqos_i       (dut_iop_awqos),
    .iop_awvalid_i     (dut_iop_awvalid),
    .iop_awready_o     (dut_iop_awready),
    .iop_wdata_i       (dut_iop_wdata),
    .iop_wstrb_i       (dut_iop_wstrb),
    .iop_wlast_i       (dut_iop_wlast),
    .iop_wvalid_i      (dut_iop_wvalid),
    .iop_wready_o      (dut_iop_wready),
    .iop_bid_o         (dut_iop_bid),
    .iop_bresp_o       (dut_iop_bresp),
    .iop_bvalid_o      (dut_iop_bvalid),
    .iop_bready_i      (dut_iop_bready),
    .iop_arid_i        (dut_iop_arid),
    .iop_araddr_i      (dut_iop_araddr),
    .iop_arlen_i       (dut_iop_arlen),
    .iop_arsize_i      (dut_iop_arsize),
    .iop_arburst_i     (dut_iop_arburst),
    .iop_arlock_i      (dut_iop_arlock),
    .iop_arcache_i     (dut_iop_arcache),
    .iop_arprot_i      (dut_iop_arprot),
    .iop_arqos_i       (dut_iop_arqos),
    .iop_arvalid_i     (dut_iop_arvalid),
    .iop_arready_o     (dut_iop_arready),
    .iop_rid_o         (dut_iop_rid),
    .iop_rdata_o       (dut_iop_rdata),
    .iop_rresp_o       (dut_iop_rresp),
    .iop_rlast_o       (dut_iop_rlast),
    .iop_rvalid_o      (dut_iop_rvalid),
    .iop_rready_i      (dut_iop_rready),
    .mem_awid_o        (dut_mem_awid),
    .mem_awaddr_o      (dut_mem_awaddr),
    .mem_awlen_o       (dut_mem_awlen),
    .mem_awsize_o      (dut_mem_awsize),
    .mem_awburst_o     (dut_mem_awburst),
    .mem_awlock_o      (dut_mem_awlock),
    .mem_awcache_o     (dut_mem_awcache),
    .mem_awprot_o      (dut_mem_awprot),
    .mem_awqos_o       (dut_mem_awqos),
    .mem_awuser_o      (dut_mem_awuser),
    .mem_awvalid_o     (dut_mem_awvalid),
    .mem_awready_i     (dut_mem_awready),
    .mem_wdata_o       (dut_mem_wdata),
    .mem_wstrb_o       (dut_mem_wstrb),
    .mem_wlast_o       (dut_mem_wlast),
    .mem_wvalid_o      (dut_mem_wvalid),
    .mem_wready_i      (dut_mem_wready),
    .mem_bid_i         (dut_mem_bid),
    .mem_bresp_i       (dut_mem_bresp),
    .mem_bvalid_i      (dut_mem_bvalid),
    .mem_bready_o      (dut_mem_bready),
    .mem_arid_o        (dut_mem_arid),
    .mem_araddr_o      (dut_mem_araddr),
    .mem_arlen_o       (dut_mem_arlen),
    .mem_arsize_o      (dut_mem_arsize),
    .mem_arburst_o     (dut_mem_arburst),
    .mem_arlock_o      (dut_mem_arlock),
    .mem_arcache_o     (dut_mem_arcache),
    .mem_arprot_o      (dut_mem_arprot),
    .mem_arqos_o       (dut_mem_arqos),
    .mem_arvalid_o     (dut_mem_arvalid),
    .mem_arready_i     (dut_mem_arready),
    .mem_rid_i         (dut_mem_rid),
    .mem_rdata_i       (dut_mem_rdata),
    .mem_rresp_i       (dut_mem_rresp),
    .mem_rlast_i       (dut_mem_rlast),
    .mem_rvalid_i      (dut_mem_rvalid),
    .mem_rready_o      (dut_mem_rready),
    .apb_pclk          (apb_pclk),
    .apb_presetn       (apb_presetn),
    .apb_psel_i        (apb_psel),
    .apb_penable_i     (apb_penable),
    .apb_pwrite_i      (apb_pwrite),
    .apb_paddr_i       (apb_paddr),
    .apb_pwdata_i      (apb_pwdata),
    .apb_pstrb_i       (apb_pstrb),
    .apb_pprot_i       (apb_pprot),
    .apb_prdata_o      (apb_prdata),
    .apb_pready_o      (apb_pready),
    .apb_pslverr_o     (apb_pslverr),
    .irq_fault_o       (irq_fault),
    .fault_n_o         (fault_n)
  );

endmodule
