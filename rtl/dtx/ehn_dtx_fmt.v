// ehn_dtx_fmt: DAT-link formatting of a line's routing decision in direct transfer
// (combinational). From the entry, the route flag, the destination fields and the two beats'
// poison it gives the one-hot destination (all zeros when not routed; bits: the N_CCP coherent
// ports, the N_IOP I/O ports, then the atomic unit), the hid (the entry index zero-extended)
// and the even control parity of each beat over {opcode DATH_DATA, txnid, hid, grant,
// ack_cnt, beat, poison, err 0}.
// Latency: combinational (an equality decode per destination, a parity tree per beat).
// Handshakes: none.

module ehn_dtx_fmt (
  trk_i,
  route_i,
  info_i,
  poison_i,
  dest_o,
  hid_o,
  cpar_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam HID_PAD_W = CCP_HID_W - TRK_W;
  localparam N_DST = N_CCP + N_IOP + 1;  // destinations: coherent, I/O, atomic
  localparam DST_AT = N_CCP + N_IOP;  // the atomic unit's destination bit

  // Decision
  input wire [TRK_W-1:0] trk_i;
  input wire route_i;
  input wire [DTX_INFO_W-1:0] info_i;
  input wire [EHN_BEATS-1:0] poison_i;  // per beat
  // Formatted fields
  output wire [N_DST-1:0] dest_o;
  output wire [CCP_HID_W-1:0] hid_o;
  output wire [EHN_BEATS-1:0] cpar_o;  // per beat

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_dtx_fmt: N_CCP must be 1 to 16");
    end
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_n_iop
      $error("ehn_dtx_fmt: N_IOP must be 1 to 8");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_fmt: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  wire [ DTX_KIND_W-1:0] fmt_kind = info_i[DTX_INFO_KIND_LSB+:DTX_KIND_W];
  wire [ CCP_PORT_W-1:0] fmt_port = info_i[DTX_INFO_PORT_LSB+:CCP_PORT_W];
  wire [  CCP_TXN_W-1:0] fmt_txn = info_i[DTX_INFO_TXN_LSB+:CCP_TXN_W];
  wire [CCP_GRANT_W-1:0] fmt_grant = info_i[DTX_INFO_GRANT_LSB+:CCP_GRANT_W];
  wire [  CCP_ACK_W-1:0] fmt_ack = info_i[DTX_INFO_ACK_LSB+:CCP_ACK_W];

  generate
    if (HID_PAD_W > 0) begin : g_hid_pad
      assign hid_o = {{HID_PAD_W{1'b0}}, trk_i};
    end else begin : g_hid
      assign hid_o = trk_i;
    end
  endgenerate

  genvar port;
  genvar beat;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_dest
      localparam [CCP_PORT_W-1:0] PORT_IDX = port;
      assign dest_o[port] = route_i & (fmt_kind == DTX_KIND_CCP) & (fmt_port == PORT_IDX);
    end
    for (port = 0; port < N_IOP; port = port + 1) begin : g_dest_iop
      localparam [CCP_PORT_W-1:0] PORT_IDX = port;
      assign dest_o[N_CCP+port] = route_i & (fmt_kind == DTX_KIND_IOP) & (fmt_port == PORT_IDX);
    end
    assign dest_o[DST_AT] = route_i & (fmt_kind == DTX_KIND_AT);

    for (beat = 0; beat < EHN_BEATS; beat = beat + 1) begin : g_cpar
      localparam [EHN_BEAT_IDX_W-1:0] BEAT_IDX = beat;
      ehn_parity #(
        .WIDTH(DTX_CPAR_W)
      ) u_cpar (
        .data_i({DATH_DATA, fmt_txn, hid_o, fmt_grant, fmt_ack, BEAT_IDX, poison_i[beat], 1'b0}),
        .par_o (cpar_o[beat])
      );
    end
  endgenerate

endmodule
