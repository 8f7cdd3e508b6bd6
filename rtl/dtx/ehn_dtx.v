// ehn_dtx: direct transfer, memory read data to the requester (doc/units/direct_transfer.rst).
// A routing table (ehn_dtx_tbl) holds, per tracker entry, the decision of the protocol-engine
// action on its memory read: ROUTE (destination port, txnid, grant, ack count) or DROP. Each
// of the N_MEM read-data streams looks its beat's entry up; an undecided beat waits with
// md_ready_o low, a DROP beat is consumed, a ROUTE beat is offered to its port's arbiter and
// registered output stage (ehn_dtx_port). Lines are streamed beat by beat, never staged whole.
// Latency: a beat taken from md in cycle c is in the stream register in c+1 and valid on its
// DAT link in c+2 when the link is free. rd_done_valid_o pulses in the cycle after the last
// beat of a read left the stream register (into an output stage, or dropped).
// Handshakes: md_* and ccp_hdat_* are valid/ready; md_ready_o depends on md_trk_i (the table
// lookup) and on the link's ready through the arbiter. The action and rd_done are events.
// Later sources (snoop data from an owner, atomic results) become further requesters of each
// port's arbiter; data for I/O requesters (SRC_IO_B) goes to the I/O bridge. Until the bridge
// exists such reads are recorded as DROP.

module ehn_dtx (
  clk,
  rst_n,
  act_valid_i,
  act_trk_i,
  act_src_i,
  act_txnid_i,
  act_data_src_i,
  act_spec_rd_i,
  act_mem_rd_i,
  act_rsp_i,
  act_grant_i,
  act_ack_cnt_i,
  md_valid_i,
  md_ready_o,
  md_trk_i,
  md_beat_i,
  md_data_i,
  md_poison_i,
  rd_done_valid_o,
  rd_done_trk_o,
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
  ccp_hdat_cpar_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_MEM = 2;  // memory read-data streams, 1, 2 or 4
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam HID_PAD_W = CCP_HID_W - TRK_W;
  // Routing-table entry fields, least significant first: {port, txnid, grant, ack_cnt}
  localparam INFO_ACK_LSB = 0;
  localparam INFO_GRANT_LSB = INFO_ACK_LSB + CCP_ACK_W;
  localparam INFO_TXN_LSB = INFO_GRANT_LSB + CCP_GRANT_W;
  localparam INFO_PORT_LSB = INFO_TXN_LSB + CCP_TXN_W;
  localparam INFO_W = INFO_PORT_LSB + CCP_PORT_W;
  // Beat payload towards a port, least significant first:
  // {txnid, hid, grant, ack_cnt, beat, poison, dpar, cpar, data}
  localparam DAT_DATA_LSB = 0;
  localparam DAT_CPAR_LSB = DAT_DATA_LSB + EHN_BEAT_W;
  localparam DAT_DPAR_LSB = DAT_CPAR_LSB + 1;
  localparam DAT_POISON_LSB = DAT_DPAR_LSB + EHN_DAT_PAR_W;
  localparam DAT_BEAT_LSB = DAT_POISON_LSB + 1;
  localparam DAT_ACK_LSB = DAT_BEAT_LSB + EHN_BEAT_IDX_W;
  localparam DAT_GRANT_LSB = DAT_ACK_LSB + CCP_ACK_W;
  localparam DAT_HID_LSB = DAT_GRANT_LSB + CCP_GRANT_W;
  localparam DAT_TXN_LSB = DAT_HID_LSB + CCP_HID_W;
  localparam DAT_W = DAT_TXN_LSB + CCP_TXN_W;
  // Bits covered by cpar: {opcode, txnid, hid, grant, ack_cnt, beat, poison, err}
  localparam CPAR_W = CCP_DAT_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W +
                      EHN_BEAT_IDX_W + 2;
  localparam integer LAST_BEAT_I = EHN_BEATS - 1;
  localparam [EHN_BEAT_IDX_W-1:0] LAST_BEAT = LAST_BEAT_I[EHN_BEAT_IDX_W-1:0];
  localparam [CCP_PORT_W:0] N_CCP_PORTS = N_CCP[CCP_PORT_W:0];

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Protocol-engine action (event, fields valid with act_valid_i)
  input wire act_valid_i;
  input wire [TRK_W-1:0] act_trk_i;
  input wire [SRC_W-1:0] act_src_i;
  input wire [CCP_TXN_W-1:0] act_txnid_i;
  input wire [DSRC_W-1:0] act_data_src_i;
  input wire act_spec_rd_i;
  input wire act_mem_rd_i;
  input wire [RSPK_W-1:0] act_rsp_i;
  input wire [CCP_GRANT_W-1:0] act_grant_i;
  input wire [CCP_ACK_W-1:0] act_ack_cnt_i;
  // Memory read data, one stream per memory port
  input wire [N_MEM-1:0] md_valid_i;
  output wire [N_MEM-1:0] md_ready_o;
  input wire [N_MEM*TRK_W-1:0] md_trk_i;
  input wire [N_MEM-1:0] md_beat_i;
  input wire [N_MEM*EHN_BEAT_W-1:0] md_data_i;
  input wire [N_MEM-1:0] md_poison_i;
  // Memory reads finished, to the tracker (events, registered)
  output wire [N_MEM-1:0] rd_done_valid_o;
  output wire [N_MEM*TRK_W-1:0] rd_done_trk_o;
  // Coherent ports: DAT, home to client (registered)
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

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_dtx: N_CCP must be 1 to 16");
    end
    if (N_MEM != 1 && N_MEM != 2 && N_MEM != 4) begin : g_bad_n_mem
      $error("ehn_dtx: N_MEM must be 1, 2 or 4");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Routing-table write from the action
  // -------------------------------------------------------------------------
  // Only actions whose lookup has memory data coming (a speculative read, or a read still to
  // be issued) write the table. The data is routed when it is what the requester receives;
  // otherwise (owner data, no data, an error outcome) it is dropped when it arrives.
  wire              dtx_wr_valid;
  wire              dtx_wr_route;
  wire [INFO_W-1:0] dtx_wr_info;

  assign dtx_wr_valid = act_valid_i & (act_spec_rd_i | act_mem_rd_i);
  assign dtx_wr_route = (act_data_src_i == DSRC_MEM) & (act_rsp_i == RSPK_DATA) &
                        ~act_src_i[SRC_IO_B] &
                        ({1'b0, act_src_i[CCP_PORT_W-1:0]} < N_CCP_PORTS);
  assign dtx_wr_info = {act_src_i[CCP_PORT_W-1:0], act_txnid_i, act_grant_i, act_ack_cnt_i};

  wire [       N_MEM-1:0] dtx_clr_valid;
  wire [ N_MEM*TRK_W-1:0] dtx_clr_trk;
  wire [       N_MEM-1:0] dtx_rd_decided;
  wire [       N_MEM-1:0] dtx_rd_route;
  wire [N_MEM*INFO_W-1:0] dtx_rd_info;

  ehn_dtx_tbl #(
    .TRK_DEPTH(TRK_DEPTH),
    .N_MEM    (N_MEM),
    .INFO_W   (INFO_W)
  ) u_tbl (
    .clk         (clk),
    .rst_n       (rst_n),
    .wr_valid_i  (dtx_wr_valid),
    .wr_trk_i    (act_trk_i),
    .wr_route_i  (dtx_wr_route),
    .wr_info_i   (dtx_wr_info),
    .clr_valid_i (dtx_clr_valid),
    .clr_trk_i   (dtx_clr_trk),
    .rd_trk_i    (md_trk_i),
    .rd_decided_o(dtx_rd_decided),
    .rd_route_o  (dtx_rd_route),
    .rd_info_o   (dtx_rd_info)
  );

  // -------------------------------------------------------------------------
  // Stream registers (s1): one beat per memory stream, with its decision
  // -------------------------------------------------------------------------
  wire [N_CCP*N_MEM-1:0] dtx_req;  // [p*N_MEM + m]: stream m offers a beat to port p
  wire [N_CCP*N_MEM-1:0] dtx_take;  // [p*N_MEM + m]: port p takes stream m's beat
  wire [      N_MEM-1:0] dtx_last;  // stream m's beat is the last of its line
  wire [N_MEM*DAT_W-1:0] dtx_dat;  // stream m's beat payload

  reg  [      N_MEM-1:0] dtx_done_valid_q;
  reg  [N_MEM*TRK_W-1:0] dtx_done_trk_q;

  genvar strm;
  genvar port;
  genvar lane;
  generate
    for (strm = 0; strm < N_MEM; strm = strm + 1) begin : g_strm
      wire [    EHN_BEAT_W-1:0] md_data = md_data_i[strm*EHN_BEAT_W+:EHN_BEAT_W];
      wire [        INFO_W-1:0] md_info = dtx_rd_info[strm*INFO_W+:INFO_W];
      wire [    CCP_PORT_W-1:0] md_port = md_info[INFO_PORT_LSB+:CCP_PORT_W];
      wire [ EHN_DAT_PAR_W-1:0] md_dpar;
      wire [         N_CCP-1:0] md_port_oh;
      wire                      md_take;

      reg                       s1_valid_q;
      reg                       s1_valid_d;
      reg  [         TRK_W-1:0] s1_trk_q;
      reg  [EHN_BEAT_IDX_W-1:0] s1_beat_q;
      reg  [    EHN_BEAT_W-1:0] s1_data_q;
      reg                       s1_poison_q;
      reg  [ EHN_DAT_PAR_W-1:0] s1_dpar_q;
      reg                       s1_route_q;
      reg  [         N_CCP-1:0] s1_port_oh_q;
      reg  [ INFO_PORT_LSB-1:0] s1_info_q;  // txnid, grant, ack_cnt (port: s1_port_oh_q)
      wire [     CCP_HID_W-1:0] s1_hid;
      wire                      s1_cpar;
      wire [         N_CCP-1:0] s1_taken_by;
      wire                      s1_go;
      wire                      s1_last;

      // Data parity is computed on the way in, in parallel with the table lookup.
      for (lane = 0; lane < EHN_DAT_PAR_W; lane = lane + 1) begin : g_dpar
        ehn_parity #(
          .WIDTH(EHN_DAT_LANE_W)
        ) u_dpar (
          .data_i(md_data[lane*EHN_DAT_LANE_W+:EHN_DAT_LANE_W]),
          .par_o (md_dpar[lane])
        );
      end

      for (port = 0; port < N_CCP; port = port + 1) begin : g_oh
        localparam [CCP_PORT_W-1:0] PORT_IDX = port;
        assign md_port_oh[port] = (md_port == PORT_IDX);
      end

      // An undecided beat waits in the memory interface; the stream register accepts a beat
      // when it is empty or its beat leaves in this cycle.
      assign md_ready_o[strm] = (~s1_valid_q | s1_go) & dtx_rd_decided[strm];
      assign md_take          = md_valid_i[strm] & md_ready_o[strm];

      always @* begin
        s1_valid_d = s1_valid_q;
        if (md_take) begin
          s1_valid_d = 1'b1;
        end else if (s1_go) begin
          s1_valid_d = 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_valid_q <= 1'b0;
        end else begin
          s1_valid_q <= s1_valid_d;
        end
      end

      always @(posedge clk) begin
        if (md_take) begin
          s1_trk_q     <= md_trk_i[strm*TRK_W+:TRK_W];
          s1_beat_q    <= md_beat_i[strm];
          s1_data_q    <= md_data;
          s1_poison_q  <= md_poison_i[strm];
          s1_dpar_q    <= md_dpar;
          s1_route_q   <= dtx_rd_route[strm];
          s1_port_oh_q <= md_port_oh;
          s1_info_q    <= md_info[INFO_PORT_LSB-1:0];
        end
      end

      if (HID_PAD_W > 0) begin : g_hid_pad
        assign s1_hid = {{HID_PAD_W{1'b0}}, s1_trk_q};
      end else begin : g_hid
        assign s1_hid = s1_trk_q;
      end

      // Control parity of the beat as it will appear on the link (opcode DATA, err 0).
      ehn_parity #(
        .WIDTH(CPAR_W)
      ) u_cpar (
        .data_i({
          DATH_DATA,
          s1_info_q[INFO_TXN_LSB+:CCP_TXN_W],
          s1_hid,
          s1_info_q[INFO_GRANT_LSB+:CCP_GRANT_W],
          s1_info_q[INFO_ACK_LSB+:CCP_ACK_W],
          s1_beat_q,
          s1_poison_q,
          1'b0
        }),
        .par_o(s1_cpar)
      );

      assign dtx_dat[strm*DAT_W+:DAT_W] = {
        s1_info_q[INFO_TXN_LSB+:CCP_TXN_W],
        s1_hid,
        s1_info_q[INFO_GRANT_LSB+:CCP_GRANT_W],
        s1_info_q[INFO_ACK_LSB+:CCP_ACK_W],
        s1_beat_q,
        s1_poison_q,
        s1_dpar_q,
        s1_cpar,
        s1_data_q
      };
      assign s1_last = (s1_beat_q == LAST_BEAT);
      assign dtx_last[strm] = s1_last;

      for (port = 0; port < N_CCP; port = port + 1) begin : g_req
        assign dtx_req[port*N_MEM+strm] = s1_valid_q & s1_route_q & s1_port_oh_q[port];
        assign s1_taken_by[port]        = dtx_take[port*N_MEM+strm];
      end

      // A DROP beat leaves at once; a ROUTE beat when its port takes it.
      assign s1_go                          = s1_valid_q & (~s1_route_q | |s1_taken_by);

      // The entry is cleared and the read reported done when its last beat leaves.
      assign dtx_clr_valid[strm]            = s1_go & s1_last;
      assign dtx_clr_trk[strm*TRK_W+:TRK_W] = s1_trk_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Read-done events (registered)
  // -------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dtx_done_valid_q <= {N_MEM{1'b0}};
    end else begin
      dtx_done_valid_q <= dtx_clr_valid;
    end
  end

  always @(posedge clk) begin
    if (|dtx_clr_valid) begin
      dtx_done_trk_q <= dtx_clr_trk;
    end
  end

  assign rd_done_valid_o = dtx_done_valid_q;
  assign rd_done_trk_o   = dtx_done_trk_q;

  // -------------------------------------------------------------------------
  // Per destination port: arbiter over the streams and output register
  // -------------------------------------------------------------------------
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      wire [DAT_W-1:0] out_dat;

      ehn_dtx_port #(
        .N_MEM(N_MEM),
        .DAT_W(DAT_W)
      ) u_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_i      (dtx_req[port*N_MEM+:N_MEM]),
        .last_i     (dtx_last),
        .dat_i      (dtx_dat),
        .take_o     (dtx_take[port*N_MEM+:N_MEM]),
        .out_valid_o(ccp_hdat_valid_o[port]),
        .out_ready_i(ccp_hdat_ready_i[port]),
        .out_dat_o  (out_dat)
      );

      assign ccp_hdat_opcode_o[port*CCP_DAT_OPC_W+:CCP_DAT_OPC_W] = DATH_DATA;
      assign ccp_hdat_err_o[port] = 1'b0;
      assign ccp_hdat_txnid_o[port*CCP_TXN_W+:CCP_TXN_W] = out_dat[DAT_TXN_LSB+:CCP_TXN_W];
      assign ccp_hdat_hid_o[port*CCP_HID_W+:CCP_HID_W] = out_dat[DAT_HID_LSB+:CCP_HID_W];
      assign ccp_hdat_grant_o[port*CCP_GRANT_W+:CCP_GRANT_W] = out_dat[DAT_GRANT_LSB+:CCP_GRANT_W];
      assign ccp_hdat_ack_cnt_o[port*CCP_ACK_W+:CCP_ACK_W] = out_dat[DAT_ACK_LSB+:CCP_ACK_W];
      assign ccp_hdat_beat_o[port*EHN_BEAT_IDX_W +: EHN_BEAT_IDX_W] =
        out_dat[DAT_BEAT_LSB +: EHN_BEAT_IDX_W];
      assign ccp_hdat_data_o[port*EHN_BEAT_W+:EHN_BEAT_W] = out_dat[DAT_DATA_LSB+:EHN_BEAT_W];
      assign ccp_hdat_poison_o[port] = out_dat[DAT_POISON_LSB];
      assign ccp_hdat_dpar_o[port*EHN_DAT_PAR_W +: EHN_DAT_PAR_W] =
        out_dat[DAT_DPAR_LSB +: EHN_DAT_PAR_W];
      assign ccp_hdat_cpar_o[port] = out_dat[DAT_CPAR_LSB];
    end
  endgenerate

endmodule
