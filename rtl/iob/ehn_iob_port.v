// ehn_iob_port: one AXI4 slave port of the I/O coherence bridge. The AR and AW channels each
// pass an address-channel decoder (ehn_iob_dec) and a burst-to-line splitter (ehn_iob_split).
// Not yet built: the read side (ehn_iob_rd) and the write side (ehn_iob_wr) that take the line
// pieces, so the piece outputs are not taken (each splitter holds its first piece, each decoder
// then its burst and a skid word), W, B and R are idle and no line request leaves. The fault
// events of the decoders are live.
// Latency: AR or AW handshake in cycle 0, decoded burst in cycle 2, first piece in cycle 3.
// Handshakes: AXI4 valid/ready on every channel (AWREADY and ARREADY registered).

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
  // Fault events
  flt_proto_o,
  flt_excl_o
);

  parameter IOP_DATA_W = 128;  // AXI data width, 64 or 128
  parameter IOP_ID_W = 4;  // AXI ID width, 1 to 8
  parameter IOP_ADDR_W = 40;  // AXI address width, PA_W to 64
  parameter PA_W = 40;  // physical address width, 32 to 52

  // The shared include declares every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IOP_STRB_W = IOP_DATA_W / 8;
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam PAGE_W = 12;
  localparam BYTES_W = PAGE_W + 1;
  localparam BEATS_W = AXI_LEN_W + 1;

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
  output wire flt_proto_o;  // protocol-error or DECERR burst, either channel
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
  assign flt_proto_o  = |prt_flt_proto;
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
  // Read and write sides: not yet built
  // -------------------------------------------------------------------------
  // The line pieces are not taken and the data and response channels are idle until the read
  // side (slots, line RAM, GetV requests, R sender) and the write side (W assembly, PutV
  // requests, B sender) exist. The signals they will consume are collected here.
  assign prt_pc_ready = 2'b00;
  assign wready_o     = 1'b0;
  assign bid_o        = {IOP_ID_W{1'b0}};
  assign bresp_o      = AXI_RESP_OKAY;
  assign bvalid_o     = 1'b0;
  assign rid_o        = {IOP_ID_W{1'b0}};
  assign rdata_o      = {IOP_DATA_W{1'b0}};
  assign rresp_o      = AXI_RESP_OKAY;
  assign rlast_o      = 1'b0;
  assign rvalid_o     = 1'b0;

  // Read only by the sides still to be built.
  /* verilator lint_off UNUSEDSIGNAL */
  wire prt_unused_not_built;
  /* verilator lint_on UNUSEDSIGNAL */
  assign prt_unused_not_built = ^{prt_pc_valid, prt_pc_id, prt_pc_line, prt_pc_off, prt_pc_size,
                                  prt_pc_beats, prt_pc_first, prt_pc_last, prt_pc_resp, wdata_i,
                                  wstrb_i, wlast_i, wvalid_i, bready_i, rready_i};

endmodule
