// ehn_iob: the I/O coherence bridge, N_IOP AXI4 slave ports (doc/units/iobridge.rst). Each port
// (ehn_iob_port) decodes and checks its AR and AW bursts, splits them into line pieces and
// serves reads (GetV) and writes (PutV). The ports' GetV and PutV queues are merged round-robin
// (ehn_rr_arb over 2 x N_IOP) into one registered request toward the ingress; line data arrives
// per port; COMP and ERR answers are decoded by port and txnid; the write-data read port
// selects the port by a registered one-hot. dat_ready_o and hrsp_ready_o are constant 1 (the
// home never waits for the bridge). Instantiated in ehn_top as u_iob.
// Latency: a port's request in cycle t is on iob_req_valid_o in t+1; wd_rd_data_o one cycle
// after wd_rd_valid_i.
// Handshakes: AXI4 valid/ready on the I/O ports; valid/ready on iob_req_*; dat_*, hrsp_* and
// wd_rd_* are never stalled.

module ehn_iob (
  clk,
  rst_n,
  // AXI4 slave ports (vectors over ports)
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
  // Line requests to the ingress
  iob_req_valid_o,
  iob_req_ready_i,
  iob_req_src_o,
  iob_req_opcode_o,
  iob_req_txnid_o,
  iob_req_addr_o,
  iob_req_full_o,
  // GetV line data from direct transfer, per port
  dat_valid_i,
  dat_ready_o,
  dat_txnid_i,
  dat_hid_i,
  dat_beat_i,
  dat_data_i,
  dat_poison_i,
  dat_err_i,
  // COMP_ACK events to the tracker, per port
  cack_valid_o,
  cack_trk_o,
  // Responses (COMP, ERR) from the tracker's response output
  hrsp_valid_i,
  hrsp_ready_o,
  hrsp_port_i,
  hrsp_opcode_i,
  hrsp_txnid_i,
  // Write-data read port for the memory interface
  wd_rd_valid_i,
  wd_rd_port_i,
  wd_rd_txnid_i,
  wd_rd_data_o,
  wd_rd_be_o,
  // Full-line lookup for direct transfer
  fl_src_i,
  fl_txnid_i,
  fl_full_o,
  // Fault events, per port
  flt_proto_o,
  flt_excl_o
);

  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter IOP_DATA_W = 128;  // AXI data width, 64 or 128
  parameter IOP_ID_W = 4;  // AXI ID width, 1 to 8
  parameter IOP_ADDR_W = 40;  // AXI address width, PA_W to 64
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2 from 8 to 128
  parameter IOB_RD_SLOTS = 32;  // read slots per port, power of 2 from 4 to 32
  parameter IOB_RD_BURSTS = 32;  // outstanding read bursts per port, power of 2 from 2 to 32
  parameter IOB_WR_SLOTS = 16;  // write slots per port, power of 2 from 2 to 32
  parameter IOB_WR_BURSTS = 16;  // outstanding write bursts per port, power of 2 from 2 to 32

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IOP_STRB_W = IOP_DATA_W / 8;
  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;

  input wire clk;
  input wire rst_n;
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
  output wire iob_req_valid_o;
  input wire iob_req_ready_i;
  output wire [SRC_W-1:0] iob_req_src_o;  // {1'b1, port}
  output wire [CCP_REQ_OPC_W-1:0] iob_req_opcode_o;  // REQ_GETV or REQ_PUTV
  output wire [CCP_TXN_W-1:0] iob_req_txnid_o;  // {PutV, slot}
  output wire [PA_W-1:0] iob_req_addr_o;  // line address, bits [5:0] zero
  output wire iob_req_full_o;  // PutV with all byte enables set
  input wire [N_IOP-1:0] dat_valid_i;
  output wire [N_IOP-1:0] dat_ready_o;  // constant 1
  input wire [N_IOP*CCP_TXN_W-1:0] dat_txnid_i;
  input wire [N_IOP*CCP_HID_W-1:0] dat_hid_i;
  input wire [N_IOP-1:0] dat_beat_i;
  input wire [N_IOP*EHN_BEAT_W-1:0] dat_data_i;
  input wire [N_IOP-1:0] dat_poison_i;
  input wire [N_IOP-1:0] dat_err_i;
  output wire [N_IOP-1:0] cack_valid_o;
  output wire [N_IOP*TRK_W-1:0] cack_trk_o;
  input wire hrsp_valid_i;
  output wire hrsp_ready_o;  // constant 1
  input wire [CCP_PORT_W-1:0] hrsp_port_i;
  input wire [CCP_RSP_OPC_W-1:0] hrsp_opcode_i;
  input wire [CCP_TXN_W-1:0] hrsp_txnid_i;
  input wire wd_rd_valid_i;
  input wire [CCP_PORT_W-1:0] wd_rd_port_i;
  input wire [CCP_TXN_W-1:0] wd_rd_txnid_i;
  output wire [EHN_LINE_W-1:0] wd_rd_data_o;  // one cycle after wd_rd_valid_i
  output wire [EHN_LINE_BE_W-1:0] wd_rd_be_o;
  input wire [SRC_W-1:0] fl_src_i;  // requester of the lookup (an I/O port: SRC_IO_B set)
  input wire [CCP_TXN_W-1:0] fl_txnid_i;
  output wire fl_full_o;  // that port's PutV txnid is outstanding and writes all 64 bytes
  output wire [N_IOP-1:0] flt_proto_o;
  output wire [N_IOP-1:0] flt_excl_o;

  generate
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_n_iop
      $error("ehn_iob: N_IOP must be 1 to 8");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (TRK_DEPTH & (TRK_DEPTH - 1)) != 0) begin : g_bad_trk
      $error("ehn_iob: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  wire [              N_IOP-1:0] iob_rq_valid;
  wire [              N_IOP-1:0] iob_rq_ready;
  wire [    N_IOP*CCP_TXN_W-1:0] iob_rq_txnid;
  wire [       N_IOP*LINE_W-1:0] iob_rq_line;
  wire [              N_IOP-1:0] iob_err_valid;
  wire [              N_IOP-1:0] iob_wq_valid;
  wire [              N_IOP-1:0] iob_wq_ready;
  wire [    N_IOP*CCP_TXN_W-1:0] iob_wq_txnid;
  wire [       N_IOP*LINE_W-1:0] iob_wq_line;
  wire [              N_IOP-1:0] iob_wq_full;
  wire [              N_IOP-1:0] iob_cmp_valid;
  wire [              N_IOP-1:0] iob_hrsp_stray;  // a response the port cannot take
  reg  [              N_IOP-1:0] iob_hrsp_stray_q;
  wire [              N_IOP-1:0] iob_port_flt;
  wire [              N_IOP-1:0] iob_wd_sel;
  wire [   N_IOP*EHN_LINE_W-1:0] iob_wd_data;
  wire [N_IOP*EHN_LINE_BE_W-1:0] iob_wd_be;
  wire [              N_IOP-1:0] iob_fl_full;
  wire [              N_IOP-1:0] iob_fl_sel;

  // A GetV (txnid bit 5 clear) answered RSPH_ERR goes to the read side; a PutV (bit 5 set)
  // answered RSPH_COMP or RSPH_ERR to the write side. Both take it as an event.
  genvar p;
  generate
    for (p = 0; p < N_IOP; p = p + 1) begin : g_dec
      assign iob_err_valid[p] = hrsp_valid_i && (hrsp_port_i == p) &&
          (hrsp_opcode_i == RSPH_ERR) && !hrsp_txnid_i[CCP_TXN_W-1];
      assign iob_cmp_valid[p] = hrsp_valid_i && (hrsp_port_i == p) &&
          ((hrsp_opcode_i == RSPH_COMP) || (hrsp_opcode_i == RSPH_ERR)) &&
          hrsp_txnid_i[CCP_TXN_W-1];
      // RSPH_COMP for a GetV, or an opcode other than COMP and ERR: no slot takes it.
      assign iob_hrsp_stray[p] = hrsp_valid_i && (hrsp_port_i == p) &&
          !iob_err_valid[p] && !iob_cmp_valid[p];
      assign iob_wd_sel[p] = wd_rd_port_i == p;
      assign iob_fl_sel[p] = fl_src_i[SRC_IO_B] && (fl_src_i[CCP_PORT_W-1:0] == p);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iob_hrsp_stray_q <= {N_IOP{1'b0}};
    end else begin
      iob_hrsp_stray_q <= iob_hrsp_stray;
    end
  end

  // The ports' events and the stray responses of each port: one registered pulse per cycle.
  assign flt_proto_o = iob_port_flt | iob_hrsp_stray_q;

  generate
    for (p = 0; p < N_IOP; p = p + 1) begin : g_port
      ehn_iob_port #(
        .IOP_DATA_W(IOP_DATA_W),
        .IOP_ID_W  (IOP_ID_W),
        .IOP_ADDR_W(IOP_ADDR_W),
        .PA_W      (PA_W),
        .TRK_DEPTH (TRK_DEPTH),
        .RD_SLOTS  (IOB_RD_SLOTS),
        .RD_BURSTS (IOB_RD_BURSTS),
        .WR_SLOTS  (IOB_WR_SLOTS),
        .WR_BURSTS (IOB_WR_BURSTS)
      ) u_port (
        .clk           (clk),
        .rst_n         (rst_n),
        .awid_i        (iop_awid_i[p*IOP_ID_W+:IOP_ID_W]),
        .awaddr_i      (iop_awaddr_i[p*IOP_ADDR_W+:IOP_ADDR_W]),
        .awlen_i       (iop_awlen_i[p*AXI_LEN_W+:AXI_LEN_W]),
        .awsize_i      (iop_awsize_i[p*AXI_SIZE_W+:AXI_SIZE_W]),
        .awburst_i     (iop_awburst_i[p*AXI_BURST_W+:AXI_BURST_W]),
        .awlock_i      (iop_awlock_i[p]),
        .awvalid_i     (iop_awvalid_i[p]),
        .awready_o     (iop_awready_o[p]),
        .wdata_i       (iop_wdata_i[p*IOP_DATA_W+:IOP_DATA_W]),
        .wstrb_i       (iop_wstrb_i[p*IOP_STRB_W+:IOP_STRB_W]),
        .wlast_i       (iop_wlast_i[p]),
        .wvalid_i      (iop_wvalid_i[p]),
        .wready_o      (iop_wready_o[p]),
        .bid_o         (iop_bid_o[p*IOP_ID_W+:IOP_ID_W]),
        .bresp_o       (iop_bresp_o[p*AXI_RESP_W+:AXI_RESP_W]),
        .bvalid_o      (iop_bvalid_o[p]),
        .bready_i      (iop_bready_i[p]),
        .arid_i        (iop_arid_i[p*IOP_ID_W+:IOP_ID_W]),
        .araddr_i      (iop_araddr_i[p*IOP_ADDR_W+:IOP_ADDR_W]),
        .arlen_i       (iop_arlen_i[p*AXI_LEN_W+:AXI_LEN_W]),
        .arsize_i      (iop_arsize_i[p*AXI_SIZE_W+:AXI_SIZE_W]),
        .arburst_i     (iop_arburst_i[p*AXI_BURST_W+:AXI_BURST_W]),
        .arlock_i      (iop_arlock_i[p]),
        .arvalid_i     (iop_arvalid_i[p]),
        .arready_o     (iop_arready_o[p]),
        .rid_o         (iop_rid_o[p*IOP_ID_W+:IOP_ID_W]),
        .rdata_o       (iop_rdata_o[p*IOP_DATA_W+:IOP_DATA_W]),
        .rresp_o       (iop_rresp_o[p*AXI_RESP_W+:AXI_RESP_W]),
        .rlast_o       (iop_rlast_o[p]),
        .rvalid_o      (iop_rvalid_o[p]),
        .rready_i      (iop_rready_i[p]),
        .rd_req_valid_o(iob_rq_valid[p]),
        .rd_req_ready_i(iob_rq_ready[p]),
        .rd_req_txnid_o(iob_rq_txnid[p*CCP_TXN_W+:CCP_TXN_W]),
        .rd_req_line_o (iob_rq_line[p*LINE_W+:LINE_W]),
        .dat_valid_i   (dat_valid_i[p]),
        .dat_txnid_i   (dat_txnid_i[p*CCP_TXN_W+:CCP_TXN_W]),
        .dat_hid_i     (dat_hid_i[p*CCP_HID_W+:CCP_HID_W]),
        .dat_beat_i    (dat_beat_i[p]),
        .dat_data_i    (dat_data_i[p*EHN_BEAT_W+:EHN_BEAT_W]),
        .dat_poison_i  (dat_poison_i[p]),
        .dat_err_i     (dat_err_i[p]),
        .err_valid_i   (iob_err_valid[p]),
        .err_txnid_i   (hrsp_txnid_i),
        .cack_valid_o  (cack_valid_o[p]),
        .cack_trk_o    (cack_trk_o[p*TRK_W+:TRK_W]),
        .wr_req_valid_o(iob_wq_valid[p]),
        .wr_req_ready_i(iob_wq_ready[p]),
        .wr_req_txnid_o(iob_wq_txnid[p*CCP_TXN_W+:CCP_TXN_W]),
        .wr_req_line_o (iob_wq_line[p*LINE_W+:LINE_W]),
        .wr_req_full_o (iob_wq_full[p]),
        .cmp_valid_i   (iob_cmp_valid[p]),
        .cmp_err_i     (hrsp_opcode_i == RSPH_ERR),
        .cmp_txnid_i   (hrsp_txnid_i),
        .wd_rd_valid_i (wd_rd_valid_i && iob_wd_sel[p]),
        .wd_rd_txnid_i (wd_rd_txnid_i),
        .wd_rd_data_o  (iob_wd_data[p*EHN_LINE_W+:EHN_LINE_W]),
        .wd_rd_be_o    (iob_wd_be[p*EHN_LINE_BE_W+:EHN_LINE_BE_W]),
        .fl_txnid_i    (fl_txnid_i),
        .fl_full_o     (iob_fl_full[p]),
        .flt_proto_o   (iob_port_flt[p]),
        .flt_excl_o    (flt_excl_o[p])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Request merge: round-robin over the ports' read and write queues, one registered request
  // -------------------------------------------------------------------------
  localparam N_RQ = 2 * N_IOP;  // requester 2p: port p's GetV queue, 2p+1: its PutV queue
  localparam RQ_IDX_W = $clog2(N_RQ);
  localparam PORT_IDX_W = (N_IOP > 1) ? $clog2(N_IOP) : 1;
  localparam MRG_W = SRC_W + CCP_REQ_OPC_W + CCP_TXN_W + LINE_W + 1;

  wire    [      N_RQ-1:0] mrg_req;
  wire    [      N_RQ-1:0] mrg_arb_req;  // the held requester alone while the offer stalls
  reg                      mrg_hold_q;
  reg     [      N_RQ-1:0] mrg_hold_gnt_q;
  wire    [      N_RQ-1:0] mrg_gnt;
  wire    [  RQ_IDX_W-1:0] mrg_gnt_idx;
  wire                     mrg_in_ready;
  reg     [     MRG_W-1:0] mrg_sel;
  wire    [     MRG_W-1:0] mrg_out;
  wire    [PORT_IDX_W-1:0] mrg_port;
  wire    [    LINE_W-1:0] mrg_line;
  integer                  mrg_p;

  generate
    for (p = 0; p < N_IOP; p = p + 1) begin : g_mrg_req
      assign mrg_req[2*p]    = iob_rq_valid[p];
      assign mrg_req[2*p+1]  = iob_wq_valid[p];
      assign iob_rq_ready[p] = mrg_gnt[2*p] && mrg_in_ready;
      assign iob_wq_ready[p] = mrg_gnt[2*p+1] && mrg_in_ready;
    end
  endgenerate

  // A request offered to the merge register and not taken stays offered unchanged (the
  // valid/ready rule on that register's input): while it is held, only the held requester
  // competes, so the grant and the payload stay with it. A queue head that is not taken
  // stays valid, so the held requester is still requesting.
  assign mrg_arb_req = mrg_hold_q ? mrg_hold_gnt_q : mrg_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_hold_q <= 1'b0;
    end else begin
      mrg_hold_q <= |mrg_arb_req && !mrg_in_ready;
    end
  end

  always @(posedge clk) begin
    if (|mrg_arb_req && !mrg_in_ready) begin
      mrg_hold_gnt_q <= mrg_gnt;
    end
  end

  ehn_rr_arb #(
    .N(N_RQ)
  ) u_mrg_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (mrg_arb_req),
    .take_i   (mrg_in_ready),
    .gnt_o    (mrg_gnt),
    .gnt_idx_o(mrg_gnt_idx)
  );

  // The source is {SRC_IO_B, port}; the payload is an AND-OR select over the one-hot grant.
  generate
    if (N_IOP > 1) begin : g_mrg_port
      assign mrg_port = mrg_gnt_idx[RQ_IDX_W-1:1];
    end else begin : g_mrg_port0
      assign mrg_port = 1'b0;
    end
  endgenerate

  always @* begin
    mrg_sel = {MRG_W{1'b0}};
    for (mrg_p = 0; mrg_p < N_IOP; mrg_p = mrg_p + 1) begin
      mrg_sel = mrg_sel | ({MRG_W{mrg_gnt[2*mrg_p]}} &
                           {{SRC_W{1'b0}},
                            REQ_GETV,
                            iob_rq_txnid[mrg_p*CCP_TXN_W+:CCP_TXN_W],
                            iob_rq_line[mrg_p*LINE_W+:LINE_W],
                            1'b0});
      mrg_sel = mrg_sel | ({MRG_W{mrg_gnt[2*mrg_p+1]}} &
                           {{SRC_W{1'b0}},
                            REQ_PUTV,
                            iob_wq_txnid[mrg_p*CCP_TXN_W+:CCP_TXN_W],
                            iob_wq_line[mrg_p*LINE_W+:LINE_W],
                            iob_wq_full[mrg_p]});
    end
    mrg_sel[MRG_W-1:MRG_W-SRC_W] = {1'b1, {(SRC_W - 1 - PORT_IDX_W) {1'b0}}, mrg_port};
  end

  ehn_pipe_reg #(
    .WIDTH(MRG_W)
  ) u_mrg_reg (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (|mrg_arb_req),
    .in_ready_o (mrg_in_ready),
    .in_data_i  (mrg_sel),
    .out_valid_o(iob_req_valid_o),
    .out_ready_i(iob_req_ready_i),
    .out_data_o (mrg_out)
  );

  assign {iob_req_src_o, iob_req_opcode_o, iob_req_txnid_o, mrg_line, iob_req_full_o} = mrg_out;
  assign iob_req_addr_o = {mrg_line, {EHN_LINE_OFF_W{1'b0}}};

  // -------------------------------------------------------------------------
  // Write-data read port: the port's RAM output, selected by a registered one-hot
  // -------------------------------------------------------------------------
  reg     [        N_IOP-1:0] wd_sel_q;
  reg     [   EHN_LINE_W-1:0] wd_data;
  reg     [EHN_LINE_BE_W-1:0] wd_be;
  integer                     wd_p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_sel_q <= {N_IOP{1'b0}};
    end else if (wd_rd_valid_i) begin
      wd_sel_q <= iob_wd_sel;
    end
  end

  always @* begin
    wd_data = {EHN_LINE_W{1'b0}};
    wd_be   = {EHN_LINE_BE_W{1'b0}};
    for (wd_p = 0; wd_p < N_IOP; wd_p = wd_p + 1) begin
      wd_data = wd_data | ({EHN_LINE_W{wd_sel_q[wd_p]}} & iob_wd_data[wd_p*EHN_LINE_W+:EHN_LINE_W]);
      wd_be   = wd_be | ({EHN_LINE_BE_W{wd_sel_q[wd_p]}} &
                         iob_wd_be[wd_p*EHN_LINE_BE_W+:EHN_LINE_BE_W]);
    end
  end

  assign wd_rd_data_o = wd_data;

  // Full-line lookup: combinational, an AND-OR over the ports.
  assign fl_full_o    = |(iob_fl_sel & iob_fl_full);
  assign wd_rd_be_o   = wd_be;

  // -------------------------------------------------------------------------
  // Always-ready inputs
  // -------------------------------------------------------------------------
  assign dat_ready_o  = {N_IOP{1'b1}};
  assign hrsp_ready_o = 1'b1;

  // AxCACHE, AxPROT and AxQOS are not used (every I/O access is coherent; the merge is
  // round-robin); the grant index's low bit (read or write) is carried by the opcode.
  /* verilator lint_off UNUSEDSIGNAL */
  wire iob_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign iob_unused = ^{iop_awcache_i, iop_awprot_i, iop_awqos_i, iop_arcache_i, iop_arprot_i,
                        iop_arqos_i, mrg_gnt_idx[0]};

endmodule
