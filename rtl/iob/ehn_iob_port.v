// ehn_iob_port: one AXI4 slave port of the I/O coherence bridge. The AR and AW channels each
// pass an address-channel decoder (ehn_iob_dec) and a burst-to-line splitter (ehn_iob_split);
// the read pieces go to the read side (ehn_iob_rd: GetV requests, line data, R), the write
// pieces to the write side (ehn_iob_wr: W assembly, PutV requests, write-data read port, B).
// Latency: AR or AW handshake in cycle 0, decoded burst in cycle 2, first piece in cycle 3,
// GetV on rd_req_valid_o in cycle 4; W beats pass an 8-beat queue (one cycle), and a PutV
// follows two cycles after its piece's last W beat when the queue was empty.
// Handshakes: AXI4 valid/ready on every channel (AWREADY, ARREADY and WREADY registered);
// valid/ready on rd_req_* and wr_req_*; dat_*, err_*, cmp_* and wd_rd_* are never stalled.

module ehn_iob_port (
  clk,
  rst_n,
  // AXI4 write address channel
  awid_i,
  awaddr_i,
  awlen_i,
  awsize_i,
  awburst_i,
  awlock_i,
  awvalid_i,
  awready_o,
  // AXI4 write data channel
  wdata_i,
  wstrb_i,
  wlast_i,
  wvalid_i,
  wready_o,
  // AXI4 write response channel
  bid_o,
  bresp_o,
  bvalid_o,
  bready_i,
  // AXI4 read address channel
  arid_i,
  araddr_i,
  arlen_i,
  arsize_i,
  arburst_i,
  arlock_i,
  arvalid_i,
  arready_o,
  // AXI4 read data channel
  rid_o,
  rdata_o,
  rresp_o,
  rlast_o,
  rvalid_o,
  rready_i,
  // GetV requests, line data, ERR answers, COMP_ACK events
  rd_req_valid_o,
  rd_req_ready_i,
  rd_req_txnid_o,
  rd_req_line_o,
  dat_valid_i,
  dat_txnid_i,
  dat_hid_i,
  dat_beat_i,
  dat_data_i,
  dat_poison_i,
  dat_err_i,
  err_valid_i,
  err_txnid_i,
  cack_valid_o,
  cack_trk_o,
  // PutV requests, COMP and ERR answers, write-data read port
  wr_req_valid_o,
  wr_req_ready_i,
  wr_req_txnid_o,
  wr_req_line_o,
  wr_req_full_o,
  cmp_valid_i,
  cmp_err_i,
  cmp_txnid_i,
  wd_rd_valid_i,
  wd_rd_txnid_i,
  wd_rd_data_o,
  wd_rd_be_o,
  fl_txnid_i,
  fl_full_o,
  // Fault events
  flt_proto_o,
  flt_excl_o
);

  parameter IOP_DATA_W = 128;  // AXI data width, 64 or 128
  parameter IOP_ID_W = 4;  // AXI ID width, 1 to 8
  parameter IOP_ADDR_W = 40;  // AXI address width, PA_W to 64
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter TRK_DEPTH = 128;  // tracker entries
  parameter RD_SLOTS = 32;  // read slots
  parameter RD_BURSTS = 32;  // outstanding read bursts
  parameter WR_SLOTS = 16;  // write slots
  parameter WR_BURSTS = 16;  // outstanding write bursts

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IOP_STRB_W = IOP_DATA_W / 8;
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam PAGE_W = 12;
  localparam BYTES_W = PAGE_W + 1;
  localparam BEATS_W = AXI_LEN_W + 1;
  localparam TRK_W = $clog2(TRK_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire [IOP_ID_W-1:0] awid_i;
  input wire [IOP_ADDR_W-1:0] awaddr_i;
  input wire [AXI_LEN_W-1:0] awlen_i;
  input wire [AXI_SIZE_W-1:0] awsize_i;
  input wire [AXI_BURST_W-1:0] awburst_i;
  input wire awlock_i;
  input wire awvalid_i;
  output wire awready_o;
  input wire [IOP_DATA_W-1:0] wdata_i;
  input wire [IOP_STRB_W-1:0] wstrb_i;
  input wire wlast_i;
  input wire wvalid_i;
  output wire wready_o;
  output wire [IOP_ID_W-1:0] bid_o;
  output wire [AXI_RESP_W-1:0] bresp_o;
  output wire bvalid_o;
  input wire bready_i;
  input wire [IOP_ID_W-1:0] arid_i;
  input wire [IOP_ADDR_W-1:0] araddr_i;
  input wire [AXI_LEN_W-1:0] arlen_i;
  input wire [AXI_SIZE_W-1:0] arsize_i;
  input wire [AXI_BURST_W-1:0] arburst_i;
  input wire arlock_i;
  input wire arvalid_i;
  output wire arready_o;
  output wire [IOP_ID_W-1:0] rid_o;
  output wire [IOP_DATA_W-1:0] rdata_o;
  output wire [AXI_RESP_W-1:0] rresp_o;
  output wire rlast_o;
  output wire rvalid_o;
  input wire rready_i;
  output wire rd_req_valid_o;
  input wire rd_req_ready_i;
  output wire [CCP_TXN_W-1:0] rd_req_txnid_o;
  output wire [LINE_W-1:0] rd_req_line_o;
  input wire dat_valid_i;
  input wire [CCP_TXN_W-1:0] dat_txnid_i;
  input wire [CCP_HID_W-1:0] dat_hid_i;
  input wire dat_beat_i;
  input wire [EHN_BEAT_W-1:0] dat_data_i;
  input wire dat_poison_i;
  input wire dat_err_i;
  input wire err_valid_i;
  input wire [CCP_TXN_W-1:0] err_txnid_i;
  output wire cack_valid_o;
  output wire [TRK_W-1:0] cack_trk_o;
  output wire wr_req_valid_o;
  input wire wr_req_ready_i;
  output wire [CCP_TXN_W-1:0] wr_req_txnid_o;
  output wire [LINE_W-1:0] wr_req_line_o;
  output wire wr_req_full_o;
  input wire cmp_valid_i;
  input wire cmp_err_i;
  input wire [CCP_TXN_W-1:0] cmp_txnid_i;
  input wire wd_rd_valid_i;
  input wire [CCP_TXN_W-1:0] wd_rd_txnid_i;
  output wire [EHN_LINE_W-1:0] wd_rd_data_o;
  output wire [EHN_LINE_BE_W-1:0] wd_rd_be_o;
  input wire [CCP_TXN_W-1:0] fl_txnid_i;  // full-line lookup (combinational)
  output wire fl_full_o;
  output wire flt_proto_o;  // protocol-error or DECERR burst, WLAST disagreement
  output wire flt_excl_o;  // exclusive access, either channel

  // -------------------------------------------------------------------------
  // Address channels: decoder and splitter per channel (index 0 read, 1 write)
  // -------------------------------------------------------------------------
  wire [                 1:0] prt_ax_valid;
  wire [                 1:0] prt_ax_ready;
  wire [      2*IOP_ID_W-1:0] prt_ax_id;
  wire [    2*IOP_ADDR_W-1:0] prt_ax_addr;
  wire [     2*AXI_LEN_W-1:0] prt_ax_len;
  wire [    2*AXI_SIZE_W-1:0] prt_ax_size;
  wire [   2*AXI_BURST_W-1:0] prt_ax_burst;
  wire [                 1:0] prt_ax_lock;
  wire [                 1:0] prt_flt_proto;
  wire                        prt_flt_wlast;
  wire                        prt_flt_rd_stray;  // stray line data or ERR on the read side
  wire                        prt_flt_wr_stray;  // stray COMP or ERR on the write side
  wire [                 1:0] prt_flt_excl;
  // Line pieces of each channel
  wire [                 1:0] prt_pc_valid;
  wire [                 1:0] prt_pc_ready;
  wire [      2*IOP_ID_W-1:0] prt_pc_id;
  wire [        2*LINE_W-1:0] prt_pc_line;
  wire [2*EHN_LINE_OFF_W-1:0] prt_pc_off;
  wire [    2*AXI_SIZE_W-1:0] prt_pc_size;
  wire [       2*BEATS_W-1:0] prt_pc_beats;
  wire [                 1:0] prt_pc_first;
  wire [                 1:0] prt_pc_last;
  wire [    2*AXI_RESP_W-1:0] prt_pc_resp;

  assign prt_ax_valid = {awvalid_i, arvalid_i};
  assign prt_ax_id    = {awid_i, arid_i};
  assign prt_ax_addr  = {awaddr_i, araddr_i};
  assign prt_ax_len   = {awlen_i, arlen_i};
  assign prt_ax_size  = {awsize_i, arsize_i};
  assign prt_ax_burst = {awburst_i, arburst_i};
  assign prt_ax_lock  = {awlock_i, arlock_i};
  assign arready_o    = prt_ax_ready[0];
  assign awready_o    = prt_ax_ready[1];
  assign flt_proto_o  = |{prt_flt_proto, prt_flt_wlast, prt_flt_rd_stray, prt_flt_wr_stray};
  assign flt_excl_o   = |prt_flt_excl;

  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_ch
      wire                  dec_valid;
      wire                  dec_ready;
      wire [  IOP_ID_W-1:0] dec_id;
      wire [      PA_W-1:0] dec_addr;
      wire [ AXI_LEN_W-1:0] dec_len;
      wire [AXI_SIZE_W-1:0] dec_size;
      wire                  dec_wrap;
      wire [AXI_RESP_W-1:0] dec_resp;
      wire [   BYTES_W-1:0] dec_bytes;
      wire [    PAGE_W-1:0] dec_wrap_lo;
      wire [   BYTES_W-1:0] dec_wrap_hi;

      ehn_iob_dec #(
        .IOP_DATA_W(IOP_DATA_W),
        .IOP_ID_W  (IOP_ID_W),
        .IOP_ADDR_W(IOP_ADDR_W),
        .PA_W      (PA_W)
      ) u_dec (
        .clk          (clk),
        .rst_n        (rst_n),
        .ax_valid_i   (prt_ax_valid[ch]),
        .ax_ready_o   (prt_ax_ready[ch]),
        .ax_id_i      (prt_ax_id[ch*IOP_ID_W+:IOP_ID_W]),
        .ax_addr_i    (prt_ax_addr[ch*IOP_ADDR_W+:IOP_ADDR_W]),
        .ax_len_i     (prt_ax_len[ch*AXI_LEN_W+:AXI_LEN_W]),
        .ax_size_i    (prt_ax_size[ch*AXI_SIZE_W+:AXI_SIZE_W]),
        .ax_burst_i   (prt_ax_burst[ch*AXI_BURST_W+:AXI_BURST_W]),
        .ax_lock_i    (prt_ax_lock[ch]),
        .dec_valid_o  (dec_valid),
        .dec_ready_i  (dec_ready),
        .dec_id_o     (dec_id),
        .dec_addr_o   (dec_addr),
        .dec_len_o    (dec_len),
        .dec_size_o   (dec_size),
        .dec_wrap_o   (dec_wrap),
        .dec_resp_o   (dec_resp),
        .dec_bytes_o  (dec_bytes),
        .dec_wrap_lo_o(dec_wrap_lo),
        .dec_wrap_hi_o(dec_wrap_hi),
        .flt_proto_o  (prt_flt_proto[ch]),
        .flt_excl_o   (prt_flt_excl[ch])
      );

      ehn_iob_split #(
        .IOP_ID_W(IOP_ID_W),
        .PA_W    (PA_W)
      ) u_split (
        .clk          (clk),
        .rst_n        (rst_n),
        .dec_valid_i  (dec_valid),
        .dec_ready_o  (dec_ready),
        .dec_id_i     (dec_id),
        .dec_addr_i   (dec_addr),
        .dec_len_i    (dec_len),
        .dec_size_i   (dec_size),
        .dec_wrap_i   (dec_wrap),
        .dec_resp_i   (dec_resp),
        .dec_bytes_i  (dec_bytes),
        .dec_wrap_lo_i(dec_wrap_lo),
        .dec_wrap_hi_i(dec_wrap_hi),
        .pc_valid_o   (prt_pc_valid[ch]),
        .pc_ready_i   (prt_pc_ready[ch]),
        .pc_id_o      (prt_pc_id[ch*IOP_ID_W+:IOP_ID_W]),
        .pc_line_o    (prt_pc_line[ch*LINE_W+:LINE_W]),
        .pc_off_o     (prt_pc_off[ch*EHN_LINE_OFF_W+:EHN_LINE_OFF_W]),
        .pc_size_o    (prt_pc_size[ch*AXI_SIZE_W+:AXI_SIZE_W]),
        .pc_beats_o   (prt_pc_beats[ch*BEATS_W+:BEATS_W]),
        .pc_first_o   (prt_pc_first[ch]),
        .pc_last_o    (prt_pc_last[ch]),
        .pc_resp_o    (prt_pc_resp[ch*AXI_RESP_W+:AXI_RESP_W])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Read side
  // -------------------------------------------------------------------------
  ehn_iob_rd #(
    .IOP_DATA_W(IOP_DATA_W),
    .IOP_ID_W  (IOP_ID_W),
    .PA_W      (PA_W),
    .TRK_DEPTH (TRK_DEPTH),
    .RD_SLOTS  (RD_SLOTS),
    .RD_BURSTS (RD_BURSTS)
  ) u_rd (
    .clk         (clk),
    .rst_n       (rst_n),
    .pc_valid_i  (prt_pc_valid[0]),
    .pc_ready_o  (prt_pc_ready[0]),
    .pc_id_i     (prt_pc_id[0+:IOP_ID_W]),
    .pc_line_i   (prt_pc_line[0+:LINE_W]),
    .pc_off_i    (prt_pc_off[0+:EHN_LINE_OFF_W]),
    .pc_size_i   (prt_pc_size[0+:AXI_SIZE_W]),
    .pc_beats_i  (prt_pc_beats[0+:BEATS_W]),
    .pc_first_i  (prt_pc_first[0]),
    .pc_last_i   (prt_pc_last[0]),
    .pc_resp_i   (prt_pc_resp[0+:AXI_RESP_W]),
    .req_valid_o (rd_req_valid_o),
    .req_ready_i (rd_req_ready_i),
    .req_txnid_o (rd_req_txnid_o),
    .req_line_o  (rd_req_line_o),
    .dat_valid_i (dat_valid_i),
    .dat_txnid_i (dat_txnid_i),
    .dat_hid_i   (dat_hid_i),
    .dat_beat_i  (dat_beat_i),
    .dat_data_i  (dat_data_i),
    .dat_poison_i(dat_poison_i),
    .dat_err_i   (dat_err_i),
    .err_valid_i (err_valid_i),
    .err_txnid_i (err_txnid_i),
    .cack_valid_o(cack_valid_o),
    .cack_trk_o  (cack_trk_o),
    .flt_stray_o (prt_flt_rd_stray),
    .rid_o       (rid_o),
    .rdata_o     (rdata_o),
    .rresp_o     (rresp_o),
    .rlast_o     (rlast_o),
    .rvalid_o    (rvalid_o),
    .rready_i    (rready_i)
  );

  // -------------------------------------------------------------------------
  // Write side
  // -------------------------------------------------------------------------
  // -------------------------------------------------------------------------
  // W beat queue: a master that sends a burst's AW with its first W beat would otherwise lose
  // the AW's decode and split (three cycles) on W at every burst; WQ_DEPTH beats cover them.
  // -------------------------------------------------------------------------
  localparam WQ_DEPTH = 8;
  localparam WQ_W = IOP_DATA_W + IOP_STRB_W + 1;

  wire                          wq_valid;
  wire                          wq_ready;
  wire [              WQ_W-1:0] wq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(WQ_DEPTH+1)-1:0] wq_count;  // the queue's ready is used
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_fifo #(
    .WIDTH(WQ_W),
    .DEPTH(WQ_DEPTH)
  ) u_wq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (wvalid_i),
    .in_ready_o (wready_o),
    .in_data_i  ({wlast_i, wstrb_i, wdata_i}),
    .out_valid_o(wq_valid),
    .out_ready_i(wq_ready),
    .out_data_o (wq_data),
    .count_o    (wq_count)
  );

  ehn_iob_wr #(
    .IOP_DATA_W(IOP_DATA_W),
    .IOP_ID_W  (IOP_ID_W),
    .PA_W      (PA_W),
    .WR_SLOTS  (WR_SLOTS),
    .WR_BURSTS (WR_BURSTS)
  ) u_wr (
    .clk        (clk),
    .rst_n      (rst_n),
    .pc_valid_i (prt_pc_valid[1]),
    .pc_ready_o (prt_pc_ready[1]),
    .pc_id_i    (prt_pc_id[IOP_ID_W+:IOP_ID_W]),
    .pc_line_i  (prt_pc_line[LINE_W+:LINE_W]),
    .pc_off_i   (prt_pc_off[EHN_LINE_OFF_W+:EHN_LINE_OFF_W]),
    .pc_size_i  (prt_pc_size[AXI_SIZE_W+:AXI_SIZE_W]),
    .pc_beats_i (prt_pc_beats[BEATS_W+:BEATS_W]),
    .pc_first_i (prt_pc_first[1]),
    .pc_last_i  (prt_pc_last[1]),
    .pc_resp_i  (prt_pc_resp[AXI_RESP_W+:AXI_RESP_W]),
    .wdata_i    (wq_data[IOP_DATA_W-1:0]),
    .wstrb_i    (wq_data[IOP_DATA_W+:IOP_STRB_W]),
    .wlast_i    (wq_data[WQ_W-1]),
    .wvalid_i   (wq_valid),
    .wready_o   (wq_ready),
    .req_valid_o(wr_req_valid_o),
    .req_ready_i(wr_req_ready_i),
    .req_txnid_o(wr_req_txnid_o),
    .req_line_o (wr_req_line_o),
    .req_full_o (wr_req_full_o),
    .cmp_valid_i(cmp_valid_i),
    .cmp_err_i  (cmp_err_i),
    .cmp_txnid_i(cmp_txnid_i),
    .rd_valid_i (wd_rd_valid_i),
    .rd_txnid_i (wd_rd_txnid_i),
    .rd_data_o  (wd_rd_data_o),
    .rd_be_o    (wd_rd_be_o),
    .fl_txnid_i (fl_txnid_i),
    .fl_full_o  (fl_full_o),
    .bid_o      (bid_o),
    .bresp_o    (bresp_o),
    .bvalid_o   (bvalid_o),
    .bready_i   (bready_i),
    .flt_wlast_o(prt_flt_wlast),
    .flt_stray_o(prt_flt_wr_stray)
  );

endmodule
