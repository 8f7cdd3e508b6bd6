// ehn_dtx_strm: one read-data stream of direct transfer (a memory stream or a coherent port's
// forwarded-data stream). A beat whose routing record is decided (lk_decided_i, looked up by
// in_trk_i outside) is taken into a two-entry stream register (ehn_skid) with its decision,
// destination port (one-hot), DAT fields and data parity. The head beat is offered to its
// port's arbiter when routed; it leaves when its DAT side is done (taken, or not routed) and
// the write-back side lets it (hold_i low).
// Latency: a beat taken in cycle c is at the head in c+1 (c+2 behind a held head); a taken
// head is on its DAT link one cycle later (ehn_dtx_port).
// Handshakes: in_* valid/ready; in_ready_o is the registered "skid entry free" ANDed with
// lk_decided_i (a TRK_DEPTH:1 select of table flops by the head's index); it has no path
// from the DAT links. take_i acknowledges req_o; done_valid_o is combinational (the owner
// registers it): the last beat of a line without a write-back left the head.

module ehn_dtx_strm (
  clk,
  rst_n,
  in_valid_i,
  in_ready_o,
  in_trk_i,
  in_beat_i,
  in_data_i,
  in_poison_i,
  in_wb_i,
  lk_decided_i,
  lk_route_i,
  lk_info_i,
  req_o,
  take_i,
  last_o,
  dat_o,
  hold_i,
  hd_valid_o,
  hd_beat_o,
  hd_wb_o,
  hd_dat_ok_o,
  hd_go_o,
  hd_trk_o,
  hd_data_o,
  hd_poison_o,
  done_valid_o,
  done_trk_o
);

  parameter N_CCP = 8;  // coherent ports (DAT links), 1 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam HID_PAD_W = CCP_HID_W - TRK_W;
  // Fields held in the stream register besides the destination port
  localparam LOW_INFO_W = DTX_INFO_PORT_LSB;  // txnid, grant, ack_cnt
  // Stream register word, least significant first:
  // {data, dpar, poison, beat, trk, route, wb, low info, destination one-hot}
  localparam W_DATA_LSB = 0;
  localparam W_DPAR_LSB = W_DATA_LSB + EHN_BEAT_W;
  localparam W_POISON_LSB = W_DPAR_LSB + EHN_DAT_PAR_W;
  localparam W_BEAT_LSB = W_POISON_LSB + 1;
  localparam W_TRK_LSB = W_BEAT_LSB + EHN_BEAT_IDX_W;
  localparam W_ROUTE_LSB = W_TRK_LSB + TRK_W;
  localparam W_WB_LSB = W_ROUTE_LSB + 1;
  localparam W_INFO_LSB = W_WB_LSB + 1;
  localparam W_DEST_LSB = W_INFO_LSB + LOW_INFO_W;
  localparam W_W = W_DEST_LSB + N_CCP;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Incoming beats
  input wire in_valid_i;
  output wire in_ready_o;
  input wire [TRK_W-1:0] in_trk_i;
  input wire [EHN_BEAT_IDX_W-1:0] in_beat_i;
  input wire [EHN_BEAT_W-1:0] in_data_i;
  input wire in_poison_i;
  input wire in_wb_i;  // the beat belongs to a line written to memory
  // Routing record of in_trk_i (combinational lookup)
  input wire lk_decided_i;
  input wire lk_route_i;
  input wire [DTX_INFO_W-1:0] lk_info_i;
  // Offer to the destination port's arbiter
  output wire [N_CCP-1:0] req_o;
  input wire [N_CCP-1:0] take_i;
  output wire last_o;
  output wire [DTX_DAT_W-1:0] dat_o;
  // Write-back side: the head may not leave in this cycle
  input wire hold_i;
  // Head of the stream register
  output wire hd_valid_o;
  output wire [EHN_BEAT_IDX_W-1:0] hd_beat_o;
  output wire hd_wb_o;
  output wire hd_dat_ok_o;  // registered: the head needs nothing more from a DAT link
  output wire hd_go_o;  // the head leaves in this cycle
  output wire [TRK_W-1:0] hd_trk_o;
  output wire [EHN_BEAT_W-1:0] hd_data_o;
  output wire hd_poison_o;
  // A line without a write-back is finished (its last beat left the head)
  output wire done_valid_o;
  output wire [TRK_W-1:0] done_trk_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_dtx_strm: N_CCP must be 1 to 16");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_strm: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Input: destination decode and data parity, in parallel with the table lookup
  // -------------------------------------------------------------------------
  wire [   CCP_PORT_W-1:0] st_in_port;
  wire [        N_CCP-1:0] st_in_dest;
  wire [EHN_DAT_PAR_W-1:0] st_in_dpar;
  wire [          W_W-1:0] st_in_word;
  wire                     st_skid_ready;

  assign st_in_port = lk_info_i[DTX_INFO_PORT_LSB+:CCP_PORT_W];

  genvar port;
  genvar lane;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_dest
      localparam [CCP_PORT_W-1:0] PORT_IDX = port;
      assign st_in_dest[port] = (st_in_port == PORT_IDX);
    end
    for (lane = 0; lane < EHN_DAT_PAR_W; lane = lane + 1) begin : g_dpar
      ehn_parity #(
        .WIDTH(EHN_DAT_LANE_W)
      ) u_dpar (
        .data_i(in_data_i[lane*EHN_DAT_LANE_W+:EHN_DAT_LANE_W]),
        .par_o (st_in_dpar[lane])
      );
    end
  endgenerate

  assign st_in_word = {
    st_in_dest,
    lk_info_i[LOW_INFO_W-1:0],
    in_wb_i,
    lk_route_i,
    in_trk_i,
    in_beat_i,
    in_poison_i,
    st_in_dpar,
    in_data_i
  };

  // An undecided beat waits where it is; a decided one enters the stream register.
  assign in_ready_o = st_skid_ready & lk_decided_i;

  // -------------------------------------------------------------------------
  // Stream register
  // -------------------------------------------------------------------------
  wire           st_hd_valid;
  wire [W_W-1:0] st_hd;
  wire           st_go;

  ehn_skid #(
    .WIDTH(W_W)
  ) u_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (in_valid_i & lk_decided_i),
    .in_ready_o (st_skid_ready),
    .in_data_i  (st_in_word),
    .out_valid_o(st_hd_valid),
    .out_ready_i(st_go),
    .out_data_o (st_hd)
  );

  wire [    EHN_BEAT_W-1:0] st_hd_data = st_hd[W_DATA_LSB+:EHN_BEAT_W];
  wire [ EHN_DAT_PAR_W-1:0] st_hd_dpar = st_hd[W_DPAR_LSB+:EHN_DAT_PAR_W];
  wire                      st_hd_poison = st_hd[W_POISON_LSB];
  wire [EHN_BEAT_IDX_W-1:0] st_hd_beat = st_hd[W_BEAT_LSB+:EHN_BEAT_IDX_W];
  wire [         TRK_W-1:0] st_hd_trk = st_hd[W_TRK_LSB+:TRK_W];
  wire                      st_hd_route = st_hd[W_ROUTE_LSB];
  wire                      st_hd_wb = st_hd[W_WB_LSB];
  wire [    LOW_INFO_W-1:0] st_hd_info = st_hd[W_INFO_LSB+:LOW_INFO_W];
  wire [         N_CCP-1:0] st_hd_dest = st_hd[W_DEST_LSB+:N_CCP];
  wire                      st_hd_last = (st_hd_beat == DTX_LAST_BEAT);

  // -------------------------------------------------------------------------
  // DAT side: offered until taken; the head may stay after its take (write-back pending)
  // -------------------------------------------------------------------------
  reg                       st_dat_done_q;
  reg                       st_dat_done_d;
  wire                      st_taken;
  wire                      st_dat_ok_now;

  assign req_o         = {N_CCP{st_hd_valid & st_hd_route & ~st_dat_done_q}} & st_hd_dest;
  // A port takes only a beat it was offered (take_i is a subset of req_o).
  assign st_taken      = |take_i;
  assign st_dat_ok_now = ~st_hd_route | st_dat_done_q | st_taken;
  assign st_go         = st_hd_valid & st_dat_ok_now & ~hold_i;

  always @* begin
    st_dat_done_d = st_dat_done_q;
    if (st_go) begin
      st_dat_done_d = 1'b0;
    end else if (st_taken) begin
      st_dat_done_d = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_dat_done_q <= 1'b0;
    end else begin
      st_dat_done_q <= st_dat_done_d;
    end
  end

  // -------------------------------------------------------------------------
  // DAT payload: hid is the entry index; control parity as the beat appears on the link
  // (opcode DATA, err 0), computed from the stream register.
  // -------------------------------------------------------------------------
  wire [CCP_HID_W-1:0] st_hid;
  wire                 st_cpar;

  generate
    if (HID_PAD_W > 0) begin : g_hid_pad
      assign st_hid = {{HID_PAD_W{1'b0}}, st_hd_trk};
    end else begin : g_hid
      assign st_hid = st_hd_trk;
    end
  endgenerate

  ehn_parity #(
    .WIDTH(DTX_CPAR_W)
  ) u_cpar (
    .data_i({
      DATH_DATA,
      st_hd_info[DTX_INFO_TXN_LSB+:CCP_TXN_W],
      st_hid,
      st_hd_info[DTX_INFO_GRANT_LSB+:CCP_GRANT_W],
      st_hd_info[DTX_INFO_ACK_LSB+:CCP_ACK_W],
      st_hd_beat,
      st_hd_poison,
      1'b0
    }),
    .par_o(st_cpar)
  );

  assign dat_o = {
    st_hd_info[DTX_INFO_TXN_LSB+:CCP_TXN_W],
    st_hid,
    st_hd_info[DTX_INFO_GRANT_LSB+:CCP_GRANT_W],
    st_hd_info[DTX_INFO_ACK_LSB+:CCP_ACK_W],
    st_hd_beat,
    st_hd_poison,
    st_hd_dpar,
    st_cpar,
    st_hd_data
  };
  assign last_o = st_hd_last;

  // -------------------------------------------------------------------------
  // Head and events
  // -------------------------------------------------------------------------
  assign hd_valid_o = st_hd_valid;
  assign hd_beat_o = st_hd_beat;
  assign hd_wb_o = st_hd_wb;
  assign hd_dat_ok_o = ~st_hd_route | st_dat_done_q;
  assign hd_go_o = st_go;
  assign hd_trk_o = st_hd_trk;
  assign hd_data_o = st_hd_data;
  assign hd_poison_o = st_hd_poison;

  // A line that is written to memory finishes at its write-back handshake instead.
  assign done_valid_o = st_go & st_hd_last & ~st_hd_wb;
  assign done_trk_o = st_hd_trk;

endmodule
