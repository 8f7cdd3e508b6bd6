// Unit-bench wrapper of the I/O coherence bridge (ehn_iob). Each I/O port's AXI4 slave
// channels are split out of the per-port vectors into g_iop[i] with cocotbext-axi's names
// (iop_awid, iop_awvalid, ...) so that one Python master drives each port; the home side
// (iob_req_*, dat_*, cack_*, hrsp_*, wd_rd_*, flt_*) keeps the bridge's port names as
// wrapper signals driven or read by the bench's home model. No logic is added.
module ehn_iob_tb #(
  parameter N_IOP      = 1,
  parameter IOP_DATA_W = 64,
  parameter IOP_ID_W   = 4,
  parameter PA_W       = 40,
  parameter TRK_DEPTH  = 16
);
  `include "ehn_defs.vh"
  localparam IOP_STRB_W = IOP_DATA_W / 8;
  localparam TRK_W = $clog2(TRK_DEPTH);

  reg                          clk;
  reg                          rst_n;

  wire [   N_IOP*IOP_ID_W-1:0] awid;
  wire [       N_IOP*PA_W-1:0] awaddr;
  wire [  N_IOP*AXI_LEN_W-1:0] awlen;
  wire [ N_IOP*AXI_SIZE_W-1:0] awsize;
  wire [N_IOP*AXI_BURST_W-1:0] awburst;
  wire [            N_IOP-1:0] awlock;
  wire [            N_IOP-1:0] awvalid;
  wire [            N_IOP-1:0] awready;
  wire [ N_IOP*IOP_DATA_W-1:0] wdata;
  wire [ N_IOP*IOP_STRB_W-1:0] wstrb;
  wire [            N_IOP-1:0] wlast;
  wire [            N_IOP-1:0] wvalid;
  wire [            N_IOP-1:0] wready;
  wire [   N_IOP*IOP_ID_W-1:0] bid;
  wire [ N_IOP*AXI_RESP_W-1:0] bresp;
  wire [            N_IOP-1:0] bvalid;
  wire [            N_IOP-1:0] bready;
  wire [   N_IOP*IOP_ID_W-1:0] arid;
  wire [       N_IOP*PA_W-1:0] araddr;
  wire [  N_IOP*AXI_LEN_W-1:0] arlen;
  wire [ N_IOP*AXI_SIZE_W-1:0] arsize;
  wire [N_IOP*AXI_BURST_W-1:0] arburst;
  wire [            N_IOP-1:0] arlock;
  wire [            N_IOP-1:0] arvalid;
  wire [            N_IOP-1:0] arready;
  wire [   N_IOP*IOP_ID_W-1:0] rid;
  wire [ N_IOP*IOP_DATA_W-1:0] rdata;
  wire [ N_IOP*AXI_RESP_W-1:0] rresp;
  wire [            N_IOP-1:0] rlast;
  wire [            N_IOP-1:0] rvalid;
  wire [            N_IOP-1:0] rready;

  // home side, driven and read by the bench
  wire                         iob_req_valid_o;
  reg                          iob_req_ready_i;
  wire [            SRC_W-1:0] iob_req_src_o;
  wire [    CCP_REQ_OPC_W-1:0] iob_req_opcode_o;
  wire [        CCP_TXN_W-1:0] iob_req_txnid_o;
  wire [             PA_W-1:0] iob_req_addr_o;
  wire                         iob_req_full_o;
  reg  [            N_IOP-1:0] dat_valid_i;
  wire [            N_IOP-1:0] dat_ready_o;
  reg  [  N_IOP*CCP_TXN_W-1:0] dat_txnid_i;
  reg  [  N_IOP*CCP_HID_W-1:0] dat_hid_i;
  reg  [            N_IOP-1:0] dat_beat_i;
  reg  [ N_IOP*EHN_BEAT_W-1:0] dat_data_i;
  reg  [            N_IOP-1:0] dat_poison_i;
  reg  [            N_IOP-1:0] dat_err_i;
  wire [            N_IOP-1:0] cack_valid_o;
  wire [      N_IOP*TRK_W-1:0] cack_trk_o;
  reg                          hrsp_valid_i;
  wire                         hrsp_ready_o;
  reg  [       CCP_PORT_W-1:0] hrsp_port_i;
  reg  [    CCP_RSP_OPC_W-1:0] hrsp_opcode_i;
  reg  [        CCP_TXN_W-1:0] hrsp_txnid_i;
  reg                          wd_rd_valid_i;
  reg  [       CCP_PORT_W-1:0] wd_rd_port_i;
  reg  [        CCP_TXN_W-1:0] wd_rd_txnid_i;
  wire [       EHN_LINE_W-1:0] wd_rd_data_o;
  wire [    EHN_LINE_BE_W-1:0] wd_rd_be_o;
  reg  [            SRC_W-1:0] fl_src_i;
  reg  [        CCP_TXN_W-1:0] fl_txnid_i;
  wire                         fl_full_o;
  wire [            N_IOP-1:0] flt_proto_o;
  wire [            N_IOP-1:0] flt_excl_o;

  genvar i;
  generate
    for (i = 0; i < N_IOP; i = i + 1) begin : g_iop
      reg  [   IOP_ID_W-1:0] iop_awid;
      reg  [       PA_W-1:0] iop_awaddr;
      reg  [  AXI_LEN_W-1:0] iop_awlen;
      reg  [ AXI_SIZE_W-1:0] iop_awsize;
      reg  [AXI_BURST_W-1:0] iop_awburst;
      reg                    iop_awlock;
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
      reg  [       PA_W-1:0] iop_araddr;
      reg  [  AXI_LEN_W-1:0] iop_arlen;
      reg  [ AXI_SIZE_W-1:0] iop_arsize;
      reg  [AXI_BURST_W-1:0] iop_arburst;
      reg                    iop_arlock;
      reg                    iop_arvalid;
      wire                   iop_arready;
      wire [   IOP_ID_W-1:0] iop_rid;
      wire [ IOP_DATA_W-1:0] iop_rdata;
      wire [ AXI_RESP_W-1:0] iop_rresp;
      wire                   iop_rlast;
      wire                   iop_rvalid;
      reg                    iop_rready;

      assign awid[i*IOP_ID_W+:IOP_ID_W]          = iop_awid;
      assign awaddr[i*PA_W+:PA_W]                = iop_awaddr;
      assign awlen[i*AXI_LEN_W+:AXI_LEN_W]       = iop_awlen;
      assign awsize[i*AXI_SIZE_W+:AXI_SIZE_W]    = iop_awsize;
      assign awburst[i*AXI_BURST_W+:AXI_BURST_W] = iop_awburst;
      assign awlock[i]                           = iop_awlock;
      assign awvalid[i]                          = iop_awvalid;
      assign iop_awready                         = awready[i];
      assign wdata[i*IOP_DATA_W+:IOP_DATA_W]     = iop_wdata;
      assign wstrb[i*IOP_STRB_W+:IOP_STRB_W]     = iop_wstrb;
      assign wlast[i]                            = iop_wlast;
      assign wvalid[i]                           = iop_wvalid;
      assign iop_wready                          = wready[i];
      assign iop_bid                             = bid[i*IOP_ID_W+:IOP_ID_W];
      assign iop_bresp                           = bresp[i*AXI_RESP_W+:AXI_RESP_W];
      assign iop_bvalid                          = bvalid[i];
      assign bready[i]                           = iop_bready;
      assign arid[i*IOP_ID_W+:IOP_ID_W]          = iop_arid;
      assign araddr[i*PA_W+:PA_W]                = iop_araddr;
      assign arlen[i*AXI_LEN_W+:AXI_LEN_W]       = iop_arlen;
      assign arsize[i*AXI_SIZE_W+:AXI_SIZE_W]    = iop_arsize;
      assign arburst[i*AXI_BURST_W+:AXI_BURST_W] = iop_arburst;
      assign arlock[i]                           = iop_arlock;
      assign arvalid[i]                          = iop_arvalid;
      assign iop_arready                         = arready[i];
      assign iop_rid                             = rid[i*IOP_ID_W+:IOP_ID_W];
      assign iop_rdata                           = rdata[i*IOP_DATA_W+:IOP_DATA_W];
      assign iop_rresp                           = rresp[i*AXI_RESP_W+:AXI_RESP_W];
      assign iop_rlast                           = rlast[i];
      assign iop_rvalid                          = rvalid[i];
      assign rready[i]                           = iop_rready;
    end
  endgenerate

  ehn_iob #(
    .N_IOP     (N_IOP),
    .IOP_DATA_W(IOP_DATA_W),
    .IOP_ID_W  (IOP_ID_W),
    .IOP_ADDR_W(PA_W),
    .PA_W      (PA_W),
    .TRK_DEPTH (TRK_DEPTH)
  ) u_iob (
    .clk             (clk),
    .rst_n           (rst_n),
    .iop_awid_i      (awid),
    .iop_awaddr_i    (awaddr),
    .iop_awlen_i     (awlen),
    .iop_awsize_i    (awsize),
    .iop_awburst_i   (awburst),
    .iop_awlock_i    (awlock),
    .iop_awcache_i   ({N_IOP * AXI_CACHE_W{1'b0}}),
    .iop_awprot_i    ({N_IOP * AXI_PROT_W{1'b0}}),
    .iop_awqos_i     ({N_IOP * AXI_QOS_W{1'b0}}),
    .iop_awvalid_i   (awvalid),
    .iop_awready_o   (awready),
    .iop_wdata_i     (wdata),
    .iop_wstrb_i     (wstrb),
    .iop_wlast_i     (wlast),
    .iop_wvalid_i    (wvalid),
    .iop_wready_o    (wready),
    .iop_bid_o       (bid),
    .iop_bresp_o     (bresp),
    .iop_bvalid_o    (bvalid),
    .iop_bready_i    (bready),
    .iop_arid_i      (arid),
    .iop_araddr_i    (araddr),
    .iop_arlen_i     (arlen),
    .iop_arsize_i    (arsize),
    .iop_arburst_i   (arburst),
    .iop_arlock_i    (arlock),
    .iop_arcache_i   ({N_IOP * AXI_CACHE_W{1'b0}}),
    .iop_arprot_i    ({N_IOP * AXI_PROT_W{1'b0}}),
    .iop_arqos_i     ({N_IOP * AXI_QOS_W{1'b0}}),
    .iop_arvalid_i   (arvalid),
    .iop_arready_o   (arready),
    .iop_rid_o       (rid),
    .iop_rdata_o     (rdata),
    .iop_rresp_o     (rresp),
    .iop_rlast_o     (rlast),
    .iop_rvalid_o    (rvalid),
    .iop_rready_i    (rready),
    .iob_req_valid_o (iob_req_valid_o),
    .iob_req_ready_i (iob_req_ready_i),
    .iob_req_src_o   (iob_req_src_o),
    .iob_req_opcode_o(iob_req_opcode_o),
    .iob_req_txnid_o (iob_req_txnid_o),
    .iob_req_addr_o  (iob_req_addr_o),
    .iob_req_full_o  (iob_req_full_o),
    .dat_valid_i     (dat_valid_i),
    .dat_ready_o     (dat_ready_o),
    .dat_txnid_i     (dat_txnid_i),
    .dat_hid_i       (dat_hid_i),
    .dat_beat_i      (dat_beat_i),
    .dat_data_i      (dat_data_i),
    .dat_poison_i    (dat_poison_i),
    .dat_err_i       (dat_err_i),
    .cack_valid_o    (cack_valid_o),
    .cack_trk_o      (cack_trk_o),
    .hrsp_valid_i    (hrsp_valid_i),
    .hrsp_ready_o    (hrsp_ready_o),
    .hrsp_port_i     (hrsp_port_i),
    .hrsp_opcode_i   (hrsp_opcode_i),
    .hrsp_txnid_i    (hrsp_txnid_i),
    .wd_rd_valid_i   (wd_rd_valid_i),
    .wd_rd_port_i    (wd_rd_port_i),
    .wd_rd_txnid_i   (wd_rd_txnid_i),
    .wd_rd_data_o    (wd_rd_data_o),
    .wd_rd_be_o      (wd_rd_be_o),
    .fl_src_i        (fl_src_i),
    .fl_txnid_i      (fl_txnid_i),
    .fl_full_o       (fl_full_o),
    .flt_proto_o     (flt_proto_o),
    .flt_excl_o      (flt_excl_o)
  );
endmodule
