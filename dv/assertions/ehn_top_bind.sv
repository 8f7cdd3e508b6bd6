// ehn_top_bind: the protocol checkers of every external port of ehn_top, bound into it by
// the bind statement at the end of this file. One ehn_ccp_port_chk per coherent port, one
// ehn_axi4_chk per memory port and per I/O port, one ehn_apb4_chk; port n of each vector is
// at [n*W +: W]. Core-domain checkers use the synchronized core reset of ehn_top, the APB
// checker the synchronized APB reset, so that the cycles before reset release are not
// checked against outputs that are still held in reset.
// Latency: none (checkers only). Handshakes: observes every valid/ready and APB signal.

module ehn_top_bind (
  clk,
  core_rst_n,
  apb_pclk,
  apb_rst_n,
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
  apb_psel_i,
  apb_penable_i,
  apb_pwrite_i,
  apb_paddr_i,
  apb_pwdata_i,
  apb_pstrb_i,
  apb_pprot_i,
  apb_prdata_o,
  apb_pready_o,
  apb_pslverr_o
);

  parameter N_CCP = 8;
  parameter N_IOP = 4;
  parameter N_MEM = 2;
  parameter TRK_DEPTH = 128;
  parameter IOP_DATA_W = 128;
  parameter IOP_ID_W = 4;
  parameter PA_W = 40;
  parameter IOP_ADDR_W = 48;

  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"

  localparam IOP_STRB_W = IOP_DATA_W / 8;

  // Clocks and the synchronized resets of ehn_top
  input wire clk;
  input wire core_rst_n;
  input wire apb_pclk;
  input wire apb_rst_n;
  // Coherent ports: REQ
  input wire [N_CCP-1:0] ccp_req_valid_i;
  input wire [N_CCP-1:0] ccp_req_ready_o;
  input wire [N_CCP*CCP_REQ_OPC_W-1:0] ccp_req_opcode_i;
  input wire [N_CCP*CCP_TXN_W-1:0] ccp_req_txnid_i;
  input wire [N_CCP*PA_W-1:0] ccp_req_addr_i;
  input wire [N_CCP*CCP_AOP_W-1:0] ccp_req_aop_i;
  input wire [N_CCP*CCP_ASIZE_W-1:0] ccp_req_asize_i;
  input wire [N_CCP-1:0] ccp_req_crd_i;
  input wire [N_CCP-1:0] ccp_req_par_i;
  // Coherent ports: SNP
  input wire [N_CCP-1:0] ccp_snp_valid_o;
  input wire [N_CCP-1:0] ccp_snp_ready_i;
  input wire [N_CCP*CCP_SNP_OPC_W-1:0] ccp_snp_opcode_o;
  input wire [N_CCP*CCP_HID_W-1:0] ccp_snp_hid_o;
  input wire [N_CCP*PA_W-1:0] ccp_snp_addr_o;
  input wire [N_CCP-1:0] ccp_snp_par_o;
  // Coherent ports: RSP, home to client
  input wire [N_CCP-1:0] ccp_hrsp_valid_o;
  input wire [N_CCP-1:0] ccp_hrsp_ready_i;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] ccp_hrsp_opcode_o;
  input wire [N_CCP*CCP_TXN_W-1:0] ccp_hrsp_txnid_o;
  input wire [N_CCP*CCP_HID_W-1:0] ccp_hrsp_hid_o;
  input wire [N_CCP*CCP_GRANT_W-1:0] ccp_hrsp_grant_o;
  input wire [N_CCP*CCP_ACK_W-1:0] ccp_hrsp_ack_cnt_o;
  input wire [N_CCP-1:0] ccp_hrsp_par_o;
  // Coherent ports: RSP, client to home
  input wire [N_CCP-1:0] ccp_crsp_valid_i;
  input wire [N_CCP-1:0] ccp_crsp_ready_o;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] ccp_crsp_opcode_i;
  input wire [N_CCP*CCP_HID_W-1:0] ccp_crsp_hid_i;
  input wire [N_CCP-1:0] ccp_crsp_par_i;
  // Coherent ports: DAT, home to client
  input wire [N_CCP-1:0] ccp_hdat_valid_o;
  input wire [N_CCP-1:0] ccp_hdat_ready_i;
  input wire [N_CCP*CCP_DAT_OPC_W-1:0] ccp_hdat_opcode_o;
  input wire [N_CCP*CCP_TXN_W-1:0] ccp_hdat_txnid_o;
  input wire [N_CCP*CCP_HID_W-1:0] ccp_hdat_hid_o;
  input wire [N_CCP*CCP_GRANT_W-1:0] ccp_hdat_grant_o;
  input wire [N_CCP*CCP_ACK_W-1:0] ccp_hdat_ack_cnt_o;
  input wire [N_CCP*EHN_BEAT_IDX_W-1:0] ccp_hdat_beat_o;
  input wire [N_CCP*EHN_BEAT_W-1:0] ccp_hdat_data_o;
  input wire [N_CCP-1:0] ccp_hdat_poison_o;
  input wire [N_CCP-1:0] ccp_hdat_err_o;
  input wire [N_CCP*EHN_DAT_PAR_W-1:0] ccp_hdat_dpar_o;
  input wire [N_CCP-1:0] ccp_hdat_cpar_o;
  // Coherent ports: DAT, client to home
  input wire [N_CCP-1:0] ccp_cdat_valid_i;
  input wire [N_CCP-1:0] ccp_cdat_ready_o;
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
  input wire [N_IOP-1:0] iop_awready_o;
  input wire [N_IOP*IOP_DATA_W-1:0] iop_wdata_i;
  input wire [N_IOP*IOP_STRB_W-1:0] iop_wstrb_i;
  input wire [N_IOP-1:0] iop_wlast_i;
  input wire [N_IOP-1:0] iop_wvalid_i;
  input wire [N_IOP-1:0] iop_wready_o;
  input wire [N_IOP*IOP_ID_W-1:0] iop_bid_o;
  input wire [N_IOP*AXI_RESP_W-1:0] iop_bresp_o;
  input wire [N_IOP-1:0] iop_bvalid_o;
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
  input wire [N_IOP-1:0] iop_arready_o;
  input wire [N_IOP*IOP_ID_W-1:0] iop_rid_o;
  input wire [N_IOP*IOP_DATA_W-1:0] iop_rdata_o;
  input wire [N_IOP*AXI_RESP_W-1:0] iop_rresp_o;
  input wire [N_IOP-1:0] iop_rlast_o;
  input wire [N_IOP-1:0] iop_rvalid_o;
  input wire [N_IOP-1:0] iop_rready_i;
  // Memory ports: AXI4 masters
  input wire [N_MEM*MEM_ID_W-1:0] mem_awid_o;
  input wire [N_MEM*PA_W-1:0] mem_awaddr_o;
  input wire [N_MEM*AXI_LEN_W-1:0] mem_awlen_o;
  input wire [N_MEM*AXI_SIZE_W-1:0] mem_awsize_o;
  input wire [N_MEM*AXI_BURST_W-1:0] mem_awburst_o;
  input wire [N_MEM-1:0] mem_awlock_o;
  input wire [N_MEM*AXI_CACHE_W-1:0] mem_awcache_o;
  input wire [N_MEM*AXI_PROT_W-1:0] mem_awprot_o;
  input wire [N_MEM*AXI_QOS_W-1:0] mem_awqos_o;
  input wire [N_MEM*MEM_AWUSER_W-1:0] mem_awuser_o;
  input wire [N_MEM-1:0] mem_awvalid_o;
  input wire [N_MEM-1:0] mem_awready_i;
  input wire [N_MEM*EHN_BEAT_W-1:0] mem_wdata_o;
  input wire [N_MEM*EHN_BEAT_BE_W-1:0] mem_wstrb_o;
  input wire [N_MEM-1:0] mem_wlast_o;
  input wire [N_MEM-1:0] mem_wvalid_o;
  input wire [N_MEM-1:0] mem_wready_i;
  input wire [N_MEM*MEM_ID_W-1:0] mem_bid_i;
  input wire [N_MEM*AXI_RESP_W-1:0] mem_bresp_i;
  input wire [N_MEM-1:0] mem_bvalid_i;
  input wire [N_MEM-1:0] mem_bready_o;
  input wire [N_MEM*MEM_ID_W-1:0] mem_arid_o;
  input wire [N_MEM*PA_W-1:0] mem_araddr_o;
  input wire [N_MEM*AXI_LEN_W-1:0] mem_arlen_o;
  input wire [N_MEM*AXI_SIZE_W-1:0] mem_arsize_o;
  input wire [N_MEM*AXI_BURST_W-1:0] mem_arburst_o;
  input wire [N_MEM-1:0] mem_arlock_o;
  input wire [N_MEM*AXI_CACHE_W-1:0] mem_arcache_o;
  input wire [N_MEM*AXI_PROT_W-1:0] mem_arprot_o;
  input wire [N_MEM*AXI_QOS_W-1:0] mem_arqos_o;
  input wire [N_MEM-1:0] mem_arvalid_o;
  input wire [N_MEM-1:0] mem_arready_i;
  input wire [N_MEM*MEM_ID_W-1:0] mem_rid_i;
  input wire [N_MEM*EHN_BEAT_W-1:0] mem_rdata_i;
  input wire [N_MEM*AXI_RESP_W-1:0] mem_rresp_i;
  input wire [N_MEM-1:0] mem_rlast_i;
  input wire [N_MEM-1:0] mem_rvalid_i;
  input wire [N_MEM-1:0] mem_rready_o;
  // APB4 register port
  input wire apb_psel_i;
  input wire apb_penable_i;
  input wire apb_pwrite_i;
  input wire [REG_ADDR_W-1:0] apb_paddr_i;
  input wire [REG_DATA_W-1:0] apb_pwdata_i;
  input wire [REG_DATA_W/8-1:0] apb_pstrb_i;
  input wire [2:0] apb_pprot_i;
  input wire [REG_DATA_W-1:0] apb_prdata_o;
  input wire apb_pready_o;
  input wire apb_pslverr_o;

  genvar n;

  // -------------------------------------------------------------------------
  // Coherent ports
  // -------------------------------------------------------------------------
  generate
    for (n = 0; n < N_CCP; n = n + 1) begin : g_ccp
      ehn_ccp_port_chk #(
        .N_CCP    (N_CCP),
        .PA_W     (PA_W),
        .TRK_DEPTH(TRK_DEPTH)
      ) u_ccp_chk (
        .clk         (clk),
        .rst_n       (core_rst_n),
        .req_valid   (ccp_req_valid_i[n]),
        .req_ready   (ccp_req_ready_o[n]),
        .req_opcode  (ccp_req_opcode_i[n*CCP_REQ_OPC_W+:CCP_REQ_OPC_W]),
        .req_txnid   (ccp_req_txnid_i[n*CCP_TXN_W+:CCP_TXN_W]),
        .req_addr    (ccp_req_addr_i[n*PA_W+:PA_W]),
        .req_aop     (ccp_req_aop_i[n*CCP_AOP_W+:CCP_AOP_W]),
        .req_asize   (ccp_req_asize_i[n*CCP_ASIZE_W+:CCP_ASIZE_W]),
        .req_crd     (ccp_req_crd_i[n]),
        .req_par     (ccp_req_par_i[n]),
        .snp_valid   (ccp_snp_valid_o[n]),
        .snp_ready   (ccp_snp_ready_i[n]),
        .snp_opcode  (ccp_snp_opcode_o[n*CCP_SNP_OPC_W+:CCP_SNP_OPC_W]),
        .snp_hid     (ccp_snp_hid_o[n*CCP_HID_W+:CCP_HID_W]),
        .snp_addr    (ccp_snp_addr_o[n*PA_W+:PA_W]),
        .snp_par     (ccp_snp_par_o[n]),
        .hrsp_valid  (ccp_hrsp_valid_o[n]),
        .hrsp_ready  (ccp_hrsp_ready_i[n]),
        .hrsp_opcode (ccp_hrsp_opcode_o[n*CCP_RSP_OPC_W+:CCP_RSP_OPC_W]),
        .hrsp_txnid  (ccp_hrsp_txnid_o[n*CCP_TXN_W+:CCP_TXN_W]),
        .hrsp_hid    (ccp_hrsp_hid_o[n*CCP_HID_W+:CCP_HID_W]),
        .hrsp_grant  (ccp_hrsp_grant_o[n*CCP_GRANT_W+:CCP_GRANT_W]),
        .hrsp_ack_cnt(ccp_hrsp_ack_cnt_o[n*CCP_ACK_W+:CCP_ACK_W]),
        .hrsp_par    (ccp_hrsp_par_o[n]),
        .crsp_valid  (ccp_crsp_valid_i[n]),
        .crsp_ready  (ccp_crsp_ready_o[n]),
        .crsp_opcode (ccp_crsp_opcode_i[n*CCP_RSP_OPC_W+:CCP_RSP_OPC_W]),
        .crsp_hid    (ccp_crsp_hid_i[n*CCP_HID_W+:CCP_HID_W]),
        .crsp_par    (ccp_crsp_par_i[n]),
        .hdat_valid  (ccp_hdat_valid_o[n]),
        .hdat_ready  (ccp_hdat_ready_i[n]),
        .hdat_opcode (ccp_hdat_opcode_o[n*CCP_DAT_OPC_W+:CCP_DAT_OPC_W]),
        .hdat_txnid  (ccp_hdat_txnid_o[n*CCP_TXN_W+:CCP_TXN_W]),
        .hdat_hid    (ccp_hdat_hid_o[n*CCP_HID_W+:CCP_HID_W]),
        .hdat_grant  (ccp_hdat_grant_o[n*CCP_GRANT_W+:CCP_GRANT_W]),
        .hdat_ack_cnt(ccp_hdat_ack_cnt_o[n*CCP_ACK_W+:CCP_ACK_W]),
        .hdat_beat   (ccp_hdat_beat_o[n*EHN_BEAT_IDX_W+:EHN_BEAT_IDX_W]),
        .hdat_data   (ccp_hdat_data_o[n*EHN_BEAT_W+:EHN_BEAT_W]),
        .hdat_poison (ccp_hdat_poison_o[n]),
        .hdat_err    (ccp_hdat_err_o[n]),
        .hdat_dpar   (ccp_hdat_dpar_o[n*EHN_DAT_PAR_W+:EHN_DAT_PAR_W]),
        .hdat_cpar   (ccp_hdat_cpar_o[n]),
        .cdat_valid  (ccp_cdat_valid_i[n]),
        .cdat_ready  (ccp_cdat_ready_o[n]),
        .cdat_opcode (ccp_cdat_opcode_i[n*CCP_DAT_OPC_W+:CCP_DAT_OPC_W]),
        .cdat_id     (ccp_cdat_id_i[n*CCP_HID_W+:CCP_HID_W]),
        .cdat_beat   (ccp_cdat_beat_i[n*EHN_BEAT_IDX_W+:EHN_BEAT_IDX_W]),
        .cdat_data   (ccp_cdat_data_i[n*EHN_BEAT_W+:EHN_BEAT_W]),
        .cdat_be     (ccp_cdat_be_i[n*EHN_BEAT_BE_W+:EHN_BEAT_BE_W]),
        .cdat_poison (ccp_cdat_poison_i[n]),
        .cdat_dpar   (ccp_cdat_dpar_i[n*EHN_DAT_PAR_W+:EHN_DAT_PAR_W]),
        .cdat_cpar   (ccp_cdat_cpar_i[n])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Memory ports (AXI4 masters, poison on AWUSER)
  // -------------------------------------------------------------------------
  generate
    for (n = 0; n < N_MEM; n = n + 1) begin : g_mem
      ehn_axi4_chk #(
        .ID_W    (MEM_ID_W),
        .ADDR_W  (PA_W),
        .DATA_W  (EHN_BEAT_W),
        .USER_W  (MEM_AWUSER_W),
        .AW_DEPTH(32),
        .RD_DEPTH(2)
      ) u_mem_chk (
        .clk    (clk),
        .rst_n  (core_rst_n),
        .awid   (mem_awid_o[n*MEM_ID_W+:MEM_ID_W]),
        .awaddr (mem_awaddr_o[n*PA_W+:PA_W]),
        .awlen  (mem_awlen_o[n*AXI_LEN_W+:AXI_LEN_W]),
        .awsize (mem_awsize_o[n*AXI_SIZE_W+:AXI_SIZE_W]),
        .awburst(mem_awburst_o[n*AXI_BURST_W+:AXI_BURST_W]),
        .awlock (mem_awlock_o[n]),
        .awcache(mem_awcache_o[n*AXI_CACHE_W+:AXI_CACHE_W]),
        .awprot (mem_awprot_o[n*AXI_PROT_W+:AXI_PROT_W]),
        .awqos  (mem_awqos_o[n*AXI_QOS_W+:AXI_QOS_W]),
        .awuser (mem_awuser_o[n*MEM_AWUSER_W+:MEM_AWUSER_W]),
        .awvalid(mem_awvalid_o[n]),
        .awready(mem_awready_i[n]),
        .wdata  (mem_wdata_o[n*EHN_BEAT_W+:EHN_BEAT_W]),
        .wstrb  (mem_wstrb_o[n*EHN_BEAT_BE_W+:EHN_BEAT_BE_W]),
        .wlast  (mem_wlast_o[n]),
        .wvalid (mem_wvalid_o[n]),
        .wready (mem_wready_i[n]),
        .bid    (mem_bid_i[n*MEM_ID_W+:MEM_ID_W]),
        .bresp  (mem_bresp_i[n*AXI_RESP_W+:AXI_RESP_W]),
        .bvalid (mem_bvalid_i[n]),
        .bready (mem_bready_o[n]),
        .arid   (mem_arid_o[n*MEM_ID_W+:MEM_ID_W]),
        .araddr (mem_araddr_o[n*PA_W+:PA_W]),
        .arlen  (mem_arlen_o[n*AXI_LEN_W+:AXI_LEN_W]),
        .arsize (mem_arsize_o[n*AXI_SIZE_W+:AXI_SIZE_W]),
        .arburst(mem_arburst_o[n*AXI_BURST_W+:AXI_BURST_W]),
        .arlock (mem_arlock_o[n]),
        .arcache(mem_arcache_o[n*AXI_CACHE_W+:AXI_CACHE_W]),
        .arprot (mem_arprot_o[n*AXI_PROT_W+:AXI_PROT_W]),
        .arqos  (mem_arqos_o[n*AXI_QOS_W+:AXI_QOS_W]),
        .arvalid(mem_arvalid_o[n]),
        .arready(mem_arready_i[n]),
        .rid    (mem_rid_i[n*MEM_ID_W+:MEM_ID_W]),
        .rdata  (mem_rdata_i[n*EHN_BEAT_W+:EHN_BEAT_W]),
        .rresp  (mem_rresp_i[n*AXI_RESP_W+:AXI_RESP_W]),
        .rlast  (mem_rlast_i[n]),
        .rvalid (mem_rvalid_i[n]),
        .rready (mem_rready_o[n])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // I/O ports (AXI4 slaves, no AWUSER). The bridge answers illegal bursts and a WLAST that
  // disagrees with AWLEN (doc/units/iobridge.rst, Burst handling), so the master's rules are
  // not asserted here; the slave's are (valid held, payload stable, B after the write, R
  // only for an outstanding read, in order per ID, RLAST on beat ARLEN+1). RD_DEPTH covers
  // the reads a port takes before it stalls AR: its two-entry skid, the decoded burst and
  // IOB_RD_BURSTS (32) ordering rows, all of one ID at worst.
  // -------------------------------------------------------------------------
  generate
    for (n = 0; n < N_IOP; n = n + 1) begin : g_iop
      ehn_axi4_chk #(
        .ID_W        (IOP_ID_W),
        .ADDR_W      (IOP_ADDR_W),
        .DATA_W      (IOP_DATA_W),
        .USER_W      (1),
        .AW_DEPTH    (32),
        .RD_DEPTH    (64),
        .MASTER_RULES(0)
      ) u_iop_chk (
        .clk    (clk),
        .rst_n  (core_rst_n),
        .awid   (iop_awid_i[n*IOP_ID_W+:IOP_ID_W]),
        .awaddr (iop_awaddr_i[n*IOP_ADDR_W+:IOP_ADDR_W]),
        .awlen  (iop_awlen_i[n*AXI_LEN_W+:AXI_LEN_W]),
        .awsize (iop_awsize_i[n*AXI_SIZE_W+:AXI_SIZE_W]),
        .awburst(iop_awburst_i[n*AXI_BURST_W+:AXI_BURST_W]),
        .awlock (iop_awlock_i[n]),
        .awcache(iop_awcache_i[n*AXI_CACHE_W+:AXI_CACHE_W]),
        .awprot (iop_awprot_i[n*AXI_PROT_W+:AXI_PROT_W]),
        .awqos  (iop_awqos_i[n*AXI_QOS_W+:AXI_QOS_W]),
        .awuser (1'b0),
        .awvalid(iop_awvalid_i[n]),
        .awready(iop_awready_o[n]),
        .wdata  (iop_wdata_i[n*IOP_DATA_W+:IOP_DATA_W]),
        .wstrb  (iop_wstrb_i[n*IOP_STRB_W+:IOP_STRB_W]),
        .wlast  (iop_wlast_i[n]),
        .wvalid (iop_wvalid_i[n]),
        .wready (iop_wready_o[n]),
        .bid    (iop_bid_o[n*IOP_ID_W+:IOP_ID_W]),
        .bresp  (iop_bresp_o[n*AXI_RESP_W+:AXI_RESP_W]),
        .bvalid (iop_bvalid_o[n]),
        .bready (iop_bready_i[n]),
        .arid   (iop_arid_i[n*IOP_ID_W+:IOP_ID_W]),
        .araddr (iop_araddr_i[n*IOP_ADDR_W+:IOP_ADDR_W]),
        .arlen  (iop_arlen_i[n*AXI_LEN_W+:AXI_LEN_W]),
        .arsize (iop_arsize_i[n*AXI_SIZE_W+:AXI_SIZE_W]),
        .arburst(iop_arburst_i[n*AXI_BURST_W+:AXI_BURST_W]),
        .arlock (iop_arlock_i[n]),
        .arcache(iop_arcache_i[n*AXI_CACHE_W+:AXI_CACHE_W]),
        .arprot (iop_arprot_i[n*AXI_PROT_W+:AXI_PROT_W]),
        .arqos  (iop_arqos_i[n*AXI_QOS_W+:AXI_QOS_W]),
        .arvalid(iop_arvalid_i[n]),
        .arready(iop_arready_o[n]),
        .rid    (iop_rid_o[n*IOP_ID_W+:IOP_ID_W]),
        .rdata  (iop_rdata_o[n*IOP_DATA_W+:IOP_DATA_W]),
        .rresp  (iop_rresp_o[n*AXI_RESP_W+:AXI_RESP_W]),
        .rlast  (iop_rlast_o[n]),
        .rvalid (iop_rvalid_o[n]),
        .rready (iop_rready_i[n])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // APB4 register port
  // -------------------------------------------------------------------------
  ehn_apb4_chk #(
    .ADDR_W  (REG_ADDR_W),
    .DATA_W  (REG_DATA_W),
    .MAX_WAIT(0)
  ) u_apb_chk (
    .pclk   (apb_pclk),
    .presetn(apb_rst_n),
    .psel   (apb_psel_i),
    .penable(apb_penable_i),
    .pwrite (apb_pwrite_i),
    .paddr  (apb_paddr_i),
    .pwdata (apb_pwdata_i),
    .pstrb  (apb_pstrb_i),
    .pprot  (apb_pprot_i),
    .prdata (apb_prdata_o),
    .pready (apb_pready_o),
    .pslverr(apb_pslverr_o)
  );

endmodule

// Attach the checkers to every ehn_top; parameters and connections resolve in its scope.
bind ehn_top ehn_top_bind #(
  .N_CCP     (N_CCP),
  .N_IOP     (N_IOP),
  .N_MEM     (N_MEM),
  .TRK_DEPTH (TRK_DEPTH),
  .IOP_DATA_W(IOP_DATA_W),
  .IOP_ID_W  (IOP_ID_W),
  .PA_W      (PA_W),
  .IOP_ADDR_W(IOP_ADDR_W)
) u_ehn_top_bind (
  .clk               (clk),
  .core_rst_n        (core_rst_n),
  .apb_pclk          (apb_pclk),
  .apb_rst_n         (apb_rst_n),
  .ccp_req_valid_i   (ccp_req_valid_i),
  .ccp_req_ready_o   (ccp_req_ready_o),
  .ccp_req_opcode_i  (ccp_req_opcode_i),
  .ccp_req_txnid_i   (ccp_req_txnid_i),
  .ccp_req_addr_i    (ccp_req_addr_i),
  .ccp_req_aop_i     (ccp_req_aop_i),
  .ccp_req_asize_i   (ccp_req_asize_i),
  .ccp_req_crd_i     (ccp_req_crd_i),
  .ccp_req_par_i     (ccp_req_par_i),
  .ccp_snp_valid_o   (ccp_snp_valid_o),
  .ccp_snp_ready_i   (ccp_snp_ready_i),
  .ccp_snp_opcode_o  (ccp_snp_opcode_o),
  .ccp_snp_hid_o     (ccp_snp_hid_o),
  .ccp_snp_addr_o    (ccp_snp_addr_o),
  .ccp_snp_par_o     (ccp_snp_par_o),
  .ccp_hrsp_valid_o  (ccp_hrsp_valid_o),
  .ccp_hrsp_ready_i  (ccp_hrsp_ready_i),
  .ccp_hrsp_opcode_o (ccp_hrsp_opcode_o),
  .ccp_hrsp_txnid_o  (ccp_hrsp_txnid_o),
  .ccp_hrsp_hid_o    (ccp_hrsp_hid_o),
  .ccp_hrsp_grant_o  (ccp_hrsp_grant_o),
  .ccp_hrsp_ack_cnt_o(ccp_hrsp_ack_cnt_o),
  .ccp_hrsp_par_o    (ccp_hrsp_par_o),
  .ccp_crsp_valid_i  (ccp_crsp_valid_i),
  .ccp_crsp_ready_o  (ccp_crsp_ready_o),
  .ccp_crsp_opcode_i (ccp_crsp_opcode_i),
  .ccp_crsp_hid_i    (ccp_crsp_hid_i),
  .ccp_crsp_par_i    (ccp_crsp_par_i),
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
  .ccp_hdat_cpar_o   (ccp_hdat_cpar_o),
  .ccp_cdat_valid_i  (ccp_cdat_valid_i),
  .ccp_cdat_ready_o  (ccp_cdat_ready_o),
  .ccp_cdat_opcode_i (ccp_cdat_opcode_i),
  .ccp_cdat_id_i     (ccp_cdat_id_i),
  .ccp_cdat_beat_i   (ccp_cdat_beat_i),
  .ccp_cdat_data_i   (ccp_cdat_data_i),
  .ccp_cdat_be_i     (ccp_cdat_be_i),
  .ccp_cdat_poison_i (ccp_cdat_poison_i),
  .ccp_cdat_dpar_i   (ccp_cdat_dpar_i),
  .ccp_cdat_cpar_i   (ccp_cdat_cpar_i),
  .iop_awid_i        (iop_awid_i),
  .iop_awaddr_i      (iop_awaddr_i),
  .iop_awlen_i       (iop_awlen_i),
  .iop_awsize_i      (iop_awsize_i),
  .iop_awburst_i     (iop_awburst_i),
  .iop_awlock_i      (iop_awlock_i),
  .iop_awcache_i     (iop_awcache_i),
  .iop_awprot_i      (iop_awprot_i),
  .iop_awqos_i       (iop_awqos_i),
  .iop_awvalid_i     (iop_awvalid_i),
  .iop_awready_o     (iop_awready_o),
  .iop_wdata_i       (iop_wdata_i),
  .iop_wstrb_i       (iop_wstrb_i),
  .iop_wlast_i       (iop_wlast_i),
  .iop_wvalid_i      (iop_wvalid_i),
  .iop_wready_o      (iop_wready_o),
  .iop_bid_o         (iop_bid_o),
  .iop_bresp_o       (iop_bresp_o),
  .iop_bvalid_o      (iop_bvalid_o),
  .iop_bready_i      (iop_bready_i),
  .iop_arid_i        (iop_arid_i),
  .iop_araddr_i      (iop_araddr_i),
  .iop_arlen_i       (iop_arlen_i),
  .iop_arsize_i      (iop_arsize_i),
  .iop_arburst_i     (iop_arburst_i),
  .iop_arlock_i      (iop_arlock_i),
  .iop_arcache_i     (iop_arcache_i),
  .iop_arprot_i      (iop_arprot_i),
  .iop_arqos_i       (iop_arqos_i),
  .iop_arvalid_i     (iop_arvalid_i),
  .iop_arready_o     (iop_arready_o),
  .iop_rid_o         (iop_rid_o),
  .iop_rdata_o       (iop_rdata_o),
  .iop_rresp_o       (iop_rresp_o),
  .iop_rlast_o       (iop_rlast_o),
  .iop_rvalid_o      (iop_rvalid_o),
  .iop_rready_i      (iop_rready_i),
  .mem_awid_o        (mem_awid_o),
  .mem_awaddr_o      (mem_awaddr_o),
  .mem_awlen_o       (mem_awlen_o),
  .mem_awsize_o      (mem_awsize_o),
  .mem_awburst_o     (mem_awburst_o),
  .mem_awlock_o      (mem_awlock_o),
  .mem_awcache_o     (mem_awcache_o),
  .mem_awprot_o      (mem_awprot_o),
  .mem_awqos_o       (mem_awqos_o),
  .mem_awuser_o      (mem_awuser_o),
  .mem_awvalid_o     (mem_awvalid_o),
  .mem_awready_i     (mem_awready_i),
  .mem_wdata_o       (mem_wdata_o),
  .mem_wstrb_o       (mem_wstrb_o),
  .mem_wlast_o       (mem_wlast_o),
  .mem_wvalid_o      (mem_wvalid_o),
  .mem_wready_i      (mem_wready_i),
  .mem_bid_i         (mem_bid_i),
  .mem_bresp_i       (mem_bresp_i),
  .mem_bvalid_i      (mem_bvalid_i),
  .mem_bready_o      (mem_bready_o),
  .mem_arid_o        (mem_arid_o),
  .mem_araddr_o      (mem_araddr_o),
  .mem_arlen_o       (mem_arlen_o),
  .mem_arsize_o      (mem_arsize_o),
  .mem_arburst_o     (mem_arburst_o),
  .mem_arlock_o      (mem_arlock_o),
  .mem_arcache_o     (mem_arcache_o),
  .mem_arprot_o      (mem_arprot_o),
  .mem_arqos_o       (mem_arqos_o),
  .mem_arvalid_o     (mem_arvalid_o),
  .mem_arready_i     (mem_arready_i),
  .mem_rid_i         (mem_rid_i),
  .mem_rdata_i       (mem_rdata_i),
  .mem_rresp_i       (mem_rresp_i),
  .mem_rlast_i       (mem_rlast_i),
  .mem_rvalid_i      (mem_rvalid_i),
  .mem_rready_o      (mem_rready_o),
  .apb_psel_i        (apb_psel_i),
  .apb_penable_i     (apb_penable_i),
  .apb_pwrite_i      (apb_pwrite_i),
  .apb_paddr_i       (apb_paddr_i),
  .apb_pwdata_i      (apb_pwdata_i),
  .apb_pstrb_i       (apb_pstrb_i),
  .apb_pprot_i       (apb_pprot_i),
  .apb_prdata_o      (apb_prdata_o),
  .apb_pready_o      (apb_pready_o),
  .apb_pslverr_o     (apb_pslverr_o)
);
