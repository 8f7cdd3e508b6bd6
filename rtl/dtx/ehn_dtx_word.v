// ehn_dtx_word: queue-word formatting of direct transfer (combinational). From an assembled
// line, its entry, route flag and destination fields it gives the one-hot destination
// (ehn_dtx_fmt; all zeros when not routed) and the line as its two beats will appear on the
// DAT link: data, data parity per lane, poison and control parity per beat, then ack count,
// grant, hid and txnid. Used by the forwarded lane's decided-line register (ehn_dtx_dec) and
// the atomic unit's old-line return registers (ehn_dtx).
// Latency: combinational (ehn_dtx_fmt's decode and parity, a parity tree per data lane).
// Handshakes: none.

module ehn_dtx_word (
  trk_i,
  line_i,
  route_i,
  info_i,
  dest_o,
  word_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam N_DST = N_CCP + N_IOP + 1;  // destinations: coherent, I/O, atomic

  // Line and its decision
  input wire [TRK_W-1:0] trk_i;
  input wire [DTX_RL_W-1:0] line_i;
  input wire route_i;
  input wire [DTX_INFO_W-1:0] info_i;
  // Formatted line
  output wire [N_DST-1:0] dest_o;  // one-hot destination, zero if not routed
  output wire [DTX_Q_W-1:0] word_o;  // the queue word

  wire [CCP_HID_W-1:0] wd_hid;
  wire [EHN_BEATS-1:0] wd_cpar;

  ehn_dtx_fmt #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_fmt (
    .trk_i   (trk_i),
    .route_i (route_i),
    .info_i  (info_i),
    .poison_i({line_i[DTX_RL_P1_B], line_i[DTX_RL_P0_B]}),
    .dest_o  (dest_o),
    .hid_o   (wd_hid),
    .cpar_o  (wd_cpar)
  );

  genvar beat;
  genvar lane;
  generate
    for (beat = 0; beat < EHN_BEATS; beat = beat + 1) begin : g_beat
      localparam D_LSB = (beat == 0) ? DTX_RL_D0_LSB : DTX_RL_D1_LSB;
      localparam P_B = (beat == 0) ? DTX_RL_P0_B : DTX_RL_P1_B;
      wire [   EHN_BEAT_W-1:0] data = line_i[D_LSB+:EHN_BEAT_W];
      wire [EHN_DAT_PAR_W-1:0] dpar;

      for (lane = 0; lane < EHN_DAT_PAR_W; lane = lane + 1) begin : g_dpar
        ehn_parity #(
          .WIDTH(EHN_DAT_LANE_W)
        ) u_dpar (
          .data_i(data[lane*EHN_DAT_LANE_W+:EHN_DAT_LANE_W]),
          .par_o (dpar[lane])
        );
      end

      assign word_o[beat*DTX_QB_W+:DTX_QB_W] = {wd_cpar[beat], line_i[P_B], dpar, data};
    end
  endgenerate

  assign word_o[DTX_Q_ACK_LSB+:CCP_ACK_W]     = info_i[DTX_INFO_ACK_LSB+:CCP_ACK_W];
  assign word_o[DTX_Q_GRANT_LSB+:CCP_GRANT_W] = info_i[DTX_INFO_GRANT_LSB+:CCP_GRANT_W];
  assign word_o[DTX_Q_HID_LSB+:CCP_HID_W]     = wd_hid;
  assign word_o[DTX_Q_TXN_LSB+:CCP_TXN_W]     = info_i[DTX_INFO_TXN_LSB+:CCP_TXN_W];

endmodule
