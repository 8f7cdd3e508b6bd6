// ehn_dtx: direct transfer (doc/units/direct_transfer.rst). Memory read data (md_*, one
// stream per memory port) and forwarded snoop data (sd_*, one stream per coherent port) go to
// the requester's home-to-client DAT link beat by beat, without staging the line. The routing
// table (ehn_dtx_tbl) holds, per tracker entry, the action's memory record (ROUTE or DROP) and
// forward record (route, write back if dirty). A beat whose record is not written yet waits
// with its ready low. Each stream (ehn_dtx_strm) offers routed beats to its port's arbiter
// (ehn_dtx_port: N_MEM + N_CCP requesters, lines contiguous); dirty forwarded lines to be
// written are collected and handed to the memory interface (ehn_dtx_swb, swb_*).
// Latency: md beat taken in c: DAT valid in c+2; sd beat taken in c: DAT valid in c+2 (the
// ingress adds one: client-to-home DAT beat in t, DATA valid in t+3), with free links.
// rd_done pulses (registered) after a read's last beat left its stream register; fwd_done[n]
// after port n's answer was delivered and, for a write-back, taken on swb.
// Handshakes: md_*, sd_*, swb_*, ccp_hdat_* valid/ready; md_ready_o and sd_ready_o are a
// registered "room" flag ANDed with a table lookup by the head's entry (no path from the DAT
// links or swb_ready_i). Actions, rd_done and fwd_done are events.
// Data for I/O requesters (SRC_IO_B) is dropped until the I/O bridge exists.

module ehn_dtx (
  clk,
  rst_n,
  act_valid_i,
  act_trk_i,
  act_src_i,
  act_txnid_i,
  act_data_src_i,
  act_spec_rd_i,
  act_line_i,
  act_fwd_i,
  act_snp_wb_i,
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
  sd_valid_i,
  sd_ready_o,
  sd_opcode_i,
  sd_hid_i,
  sd_beat_i,
  sd_data_i,
  sd_poison_i,
  swb_valid_o,
  swb_ready_i,
  swb_trk_o,
  swb_line_o,
  swb_data_o,
  swb_poison_o,
  fwd_done_valid_o,
  fwd_done_trk_o,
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
  parameter PA_W = 40;  // physical address width, 32 to 52

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam N_SRC = N_MEM + N_CCP;  // requesters of each DAT link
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
  input wire [LINE_W-1:0] act_line_i;
  input wire [SNPK_W-1:0] act_fwd_i;
  input wire act_snp_wb_i;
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
  // Forwarded snoop data (SNP_CLEAN / SNP_DIRTY beats), one stream per coherent port
  input wire [N_CCP-1:0] sd_valid_i;
  output wire [N_CCP-1:0] sd_ready_o;
  input wire [N_CCP*CCP_DAT_OPC_W-1:0] sd_opcode_i;
  input wire [N_CCP*CCP_HID_W-1:0] sd_hid_i;
  input wire [N_CCP-1:0] sd_beat_i;
  input wire [N_CCP*EHN_BEAT_W-1:0] sd_data_i;
  input wire [N_CCP-1:0] sd_poison_i;
  // Memory write-back of forwarded dirty lines (registered)
  output wire swb_valid_o;
  input wire swb_ready_i;
  output wire [TRK_W-1:0] swb_trk_o;
  output wire [LINE_W-1:0] swb_line_o;
  output wire [EHN_LINE_W-1:0] swb_data_o;
  output wire swb_poison_o;
  // Forwards finished, per answering port, to snoop collection (events, registered)
  output wire [N_CCP-1:0] fwd_done_valid_o;
  output wire [N_CCP*TRK_W-1:0] fwd_done_trk_o;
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
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_dtx: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Routing-table write from the action
  // -------------------------------------------------------------------------
  // Memory record: written when memory data is coming (a speculative read, or a read still
  // to be issued); ROUTE when it is what the requester receives, else DROP (owner data, no
  // data, an error outcome). Forward record: written by an action with a forward; route when
  // the requester receives DATA from the owner; write back a dirty answer when the row says
  // so (wb) or when no DATA goes to the requester (the owner's line would be lost).
  wire                  dtx_ccp_ok;
  wire                  dtx_wr_mem;
  wire                  dtx_wr_mem_route;
  wire                  dtx_wr_fwd;
  wire                  dtx_fwd_data;
  wire                  dtx_wr_fwd_route;
  wire                  dtx_wr_fwd_wb;
  wire [DTX_INFO_W-1:0] dtx_wr_info;

  assign dtx_ccp_ok = ~act_src_i[SRC_IO_B] & ({1'b0, act_src_i[CCP_PORT_W-1:0]} < N_CCP_PORTS);
  assign dtx_wr_mem = act_spec_rd_i | act_mem_rd_i;
  assign dtx_wr_mem_route = (act_data_src_i == DSRC_MEM) & (act_rsp_i == RSPK_DATA) & dtx_ccp_ok;
  assign dtx_wr_fwd = (act_fwd_i != SNPK_NONE);
  assign dtx_fwd_data = (act_data_src_i == DSRC_OWNER) & (act_rsp_i == RSPK_DATA);
  assign dtx_wr_fwd_route = dtx_fwd_data & dtx_ccp_ok;
  assign dtx_wr_fwd_wb = act_snp_wb_i | ~dtx_fwd_data;
  assign dtx_wr_info = {act_src_i[CCP_PORT_W-1:0], act_txnid_i, act_grant_i, act_ack_cnt_i};

  reg  [           N_MEM-1:0] dtx_rd_done_q;
  reg  [     N_MEM*TRK_W-1:0] dtx_rd_done_trk_q;
  reg  [           N_CCP-1:0] dtx_fwd_done_q;
  reg  [     N_CCP*TRK_W-1:0] dtx_fwd_done_trk_q;
  wire [           N_MEM-1:0] dtx_m_decided;
  wire [           N_MEM-1:0] dtx_m_route;
  wire [N_MEM*DTX_INFO_W-1:0] dtx_m_info;
  wire [     N_CCP*TRK_W-1:0] dtx_f_trk;
  wire [           N_CCP-1:0] dtx_f_pending;
  wire [           N_CCP-1:0] dtx_f_route;
  wire [           N_CCP-1:0] dtx_f_wb;
  wire [N_CCP*DTX_INFO_W-1:0] dtx_f_info;
  wire [           TRK_W-1:0] dtx_ln_trk;
  wire [          LINE_W-1:0] dtx_ln_line;

  ehn_dtx_tbl #(
    .TRK_DEPTH(TRK_DEPTH),
    .N_MEM    (N_MEM),
    .N_FWD    (N_CCP),
    .INFO_W   (DTX_INFO_W),
    .LINE_W   (LINE_W)
  ) u_tbl (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid_i    (act_valid_i & (dtx_wr_mem | dtx_wr_fwd)),
    .wr_trk_i      (act_trk_i),
    .wr_mem_i      (dtx_wr_mem),
    .wr_mem_route_i(dtx_wr_mem_route),
    .wr_fwd_i      (dtx_wr_fwd),
    .wr_fwd_route_i(dtx_wr_fwd_route),
    .wr_fwd_wb_i   (dtx_wr_fwd_wb),
    .wr_info_i     (dtx_wr_info),
    .wr_line_i     (act_line_i),
    .mclr_valid_i  (dtx_rd_done_q),
    .mclr_trk_i    (dtx_rd_done_trk_q),
    .fclr_valid_i  (dtx_fwd_done_q),
    .fclr_trk_i    (dtx_fwd_done_trk_q),
    .mrd_trk_i     (md_trk_i),
    .mrd_decided_o (dtx_m_decided),
    .mrd_route_o   (dtx_m_route),
    .mrd_info_o    (dtx_m_info),
    .frd_trk_i     (dtx_f_trk),
    .frd_pending_o (dtx_f_pending),
    .frd_route_o   (dtx_f_route),
    .frd_wb_o      (dtx_f_wb),
    .frd_info_o    (dtx_f_info),
    .lrd_trk_i     (dtx_ln_trk),
    .lrd_line_o    (dtx_ln_line)
  );

  // -------------------------------------------------------------------------
  // Streams: memory streams are requesters 0 .. N_MEM-1 of every port, forwarded-data
  // streams N_MEM .. N_SRC-1.
  // -------------------------------------------------------------------------
  wire [     N_CCP*N_SRC-1:0] dtx_req;  // [s*N_CCP + p]: stream s offers a beat to port p
  wire [     N_CCP*N_SRC-1:0] dtx_take;  // [s*N_CCP + p]: port p takes stream s's beat
  wire [           N_SRC-1:0] dtx_last;  // stream s's head is the last beat of its line
  wire [ N_SRC*DTX_DAT_W-1:0] dtx_dat;  // stream s's head payload
  wire [           N_MEM-1:0] dtx_m_done;
  wire [     N_MEM*TRK_W-1:0] dtx_m_done_trk;
  wire [           N_CCP-1:0] dtx_f_done;
  wire [     N_CCP*TRK_W-1:0] dtx_f_done_trk;
  wire [           N_CCP-1:0] dtx_f_hold;
  wire [           N_CCP-1:0] dtx_f_hd_valid;
  wire [           N_CCP-1:0] dtx_f_hd_beat;
  wire [           N_CCP-1:0] dtx_f_hd_wb;
  wire [           N_CCP-1:0] dtx_f_hd_dat_ok;
  wire [           N_CCP-1:0] dtx_f_hd_go;
  wire [     N_CCP*TRK_W-1:0] dtx_f_hd_trk;
  wire [N_CCP*EHN_BEAT_W-1:0] dtx_f_hd_data;
  wire [           N_CCP-1:0] dtx_f_hd_poison;

  genvar strm;
  generate
    for (strm = 0; strm < N_MEM; strm = strm + 1) begin : g_mstrm
      /* verilator lint_off PINCONNECTEMPTY */
      ehn_dtx_strm #(
        .N_CCP    (N_CCP),
        .TRK_DEPTH(TRK_DEPTH)
      ) u_strm (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid_i  (md_valid_i[strm]),
        .in_ready_o  (md_ready_o[strm]),
        .in_trk_i    (md_trk_i[strm*TRK_W+:TRK_W]),
        .in_beat_i   (md_beat_i[strm]),
        .in_data_i   (md_data_i[strm*EHN_BEAT_W+:EHN_BEAT_W]),
        .in_poison_i (md_poison_i[strm]),
        .in_wb_i     (1'b0),
        .lk_decided_i(dtx_m_decided[strm]),
        .lk_route_i  (dtx_m_route[strm]),
        .lk_info_i   (dtx_m_info[strm*DTX_INFO_W+:DTX_INFO_W]),
        .req_o       (dtx_req[strm*N_CCP+:N_CCP]),
        .take_i      (dtx_take[strm*N_CCP+:N_CCP]),
        .last_o      (dtx_last[strm]),
        .dat_o       (dtx_dat[strm*DTX_DAT_W+:DTX_DAT_W]),
        .hold_i      (1'b0),
        // Memory data is never written back: the head outputs of the write-back side are
        // left open on purpose.
        .hd_valid_o  (),
        .hd_beat_o   (),
        .hd_wb_o     (),
        .hd_dat_ok_o (),
        .hd_go_o     (),
        .hd_trk_o    (),
        .hd_data_o   (),
        .hd_poison_o (),
        .done_valid_o(dtx_m_done[strm]),
        .done_trk_o  (dtx_m_done_trk[strm*TRK_W+:TRK_W])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end

    for (strm = 0; strm < N_CCP; strm = strm + 1) begin : g_fstrm
      localparam SRC = N_MEM + strm;
      wire [TRK_W-1:0] trk = sd_hid_i[strm*CCP_HID_W+:TRK_W];
      wire             dirty = (sd_opcode_i[strm*CCP_DAT_OPC_W+:CCP_DAT_OPC_W] == DATC_SNP_DIRTY);

      assign dtx_f_trk[strm*TRK_W+:TRK_W] = trk;

      ehn_dtx_strm #(
        .N_CCP    (N_CCP),
        .TRK_DEPTH(TRK_DEPTH)
      ) u_strm (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid_i  (sd_valid_i[strm]),
        .in_ready_o  (sd_ready_o[strm]),
        .in_trk_i    (trk),
        .in_beat_i   (sd_beat_i[strm]),
        .in_data_i   (sd_data_i[strm*EHN_BEAT_W+:EHN_BEAT_W]),
        .in_poison_i (sd_poison_i[strm]),
        .in_wb_i     (dtx_f_wb[strm] & dirty),
        .lk_decided_i(dtx_f_pending[strm]),
        .lk_route_i  (dtx_f_route[strm]),
        .lk_info_i   (dtx_f_info[strm*DTX_INFO_W+:DTX_INFO_W]),
        .req_o       (dtx_req[SRC*N_CCP+:N_CCP]),
        .take_i      (dtx_take[SRC*N_CCP+:N_CCP]),
        .last_o      (dtx_last[SRC]),
        .dat_o       (dtx_dat[SRC*DTX_DAT_W+:DTX_DAT_W]),
        .hold_i      (dtx_f_hold[strm]),
        .hd_valid_o  (dtx_f_hd_valid[strm]),
        .hd_beat_o   (dtx_f_hd_beat[strm]),
        .hd_wb_o     (dtx_f_hd_wb[strm]),
        .hd_dat_ok_o (dtx_f_hd_dat_ok[strm]),
        .hd_go_o     (dtx_f_hd_go[strm]),
        .hd_trk_o    (dtx_f_hd_trk[strm*TRK_W+:TRK_W]),
        .hd_data_o   (dtx_f_hd_data[strm*EHN_BEAT_W+:EHN_BEAT_W]),
        .hd_poison_o (dtx_f_hd_poison[strm]),
        .done_valid_o(dtx_f_done[strm]),
        .done_trk_o  (dtx_f_done_trk[strm*TRK_W+:TRK_W])
      );
    end
  endgenerate

  // The hid bits above the entry index carry nothing (hid is the zero-extended entry).
  /* verilator lint_off UNUSEDSIGNAL */
  wire             dtx_unused_hid = ^sd_hid_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // -------------------------------------------------------------------------
  // Write-back of dirty forwarded lines
  // -------------------------------------------------------------------------
  wire [N_CCP-1:0] dtx_wb_done;
  wire [TRK_W-1:0] dtx_wb_done_trk;

  ehn_dtx_swb #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W)
  ) u_swb (
    .clk            (clk),
    .rst_n          (rst_n),
    .hd_valid_i     (dtx_f_hd_valid),
    .hd_beat_i      (dtx_f_hd_beat),
    .hd_wb_i        (dtx_f_hd_wb),
    .hd_dat_ok_i    (dtx_f_hd_dat_ok),
    .hd_go_i        (dtx_f_hd_go),
    .hd_trk_i       (dtx_f_hd_trk),
    .hd_data_i      (dtx_f_hd_data),
    .hd_poison_i    (dtx_f_hd_poison),
    .hold_o         (dtx_f_hold),
    .ln_trk_o       (dtx_ln_trk),
    .ln_line_i      (dtx_ln_line),
    .swb_valid_o    (swb_valid_o),
    .swb_ready_i    (swb_ready_i),
    .swb_trk_o      (swb_trk_o),
    .swb_line_o     (swb_line_o),
    .swb_data_o     (swb_data_o),
    .swb_poison_o   (swb_poison_o),
    .wb_done_valid_o(dtx_wb_done),
    .wb_done_trk_o  (dtx_wb_done_trk)
  );

  // -------------------------------------------------------------------------
  // Done events (registered); the table records are cleared from the registered events
  // -------------------------------------------------------------------------
  // Per forwarded-data stream, a line without write-back finishes at its last beat and a
  // line with write-back at its swb handshake; ehn_dtx_swb holds a stream's last beats while
  // its line is in the write-back path, so the two never coincide for one stream.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dtx_rd_done_q  <= {N_MEM{1'b0}};
      dtx_fwd_done_q <= {N_CCP{1'b0}};
    end else begin
      dtx_rd_done_q  <= dtx_m_done;
      dtx_fwd_done_q <= dtx_f_done | dtx_wb_done;
    end
  end

  generate
    for (strm = 0; strm < N_MEM; strm = strm + 1) begin : g_mdone
      always @(posedge clk) begin
        if (dtx_m_done[strm]) begin
          dtx_rd_done_trk_q[strm*TRK_W+:TRK_W] <= dtx_m_done_trk[strm*TRK_W+:TRK_W];
        end
      end
    end
    for (strm = 0; strm < N_CCP; strm = strm + 1) begin : g_fdone
      always @(posedge clk) begin
        if (dtx_wb_done[strm]) begin
          dtx_fwd_done_trk_q[strm*TRK_W+:TRK_W] <= dtx_wb_done_trk;
        end else if (dtx_f_done[strm]) begin
          dtx_fwd_done_trk_q[strm*TRK_W+:TRK_W] <= dtx_f_done_trk[strm*TRK_W+:TRK_W];
        end
      end
    end
  endgenerate

  assign rd_done_valid_o  = dtx_rd_done_q;
  assign rd_done_trk_o    = dtx_rd_done_trk_q;
  assign fwd_done_valid_o = dtx_fwd_done_q;
  assign fwd_done_trk_o   = dtx_fwd_done_trk_q;

  // -------------------------------------------------------------------------
  // Per destination port: arbiter over the streams and output register
  // -------------------------------------------------------------------------
  genvar port;
  genvar src;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      wire [    N_SRC-1:0] req;
      wire [    N_SRC-1:0] take;
      wire [DTX_DAT_W-1:0] out_dat;

      for (src = 0; src < N_SRC; src = src + 1) begin : g_src
        assign req[src]                 = dtx_req[src*N_CCP+port];
        assign dtx_take[src*N_CCP+port] = take[src];
      end

      ehn_dtx_port #(
        .N_SRC(N_SRC),
        .DAT_W(DTX_DAT_W)
      ) u_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_i      (req),
        .last_i     (dtx_last),
        .dat_i      (dtx_dat),
        .take_o     (take),
        .out_valid_o(ccp_hdat_valid_o[port]),
        .out_ready_i(ccp_hdat_ready_i[port]),
        .out_dat_o  (out_dat)
      );

      assign ccp_hdat_opcode_o[port*CCP_DAT_OPC_W+:CCP_DAT_OPC_W] = DATH_DATA;
      assign ccp_hdat_err_o[port] = 1'b0;
      assign ccp_hdat_txnid_o[port*CCP_TXN_W+:CCP_TXN_W] = out_dat[DTX_DAT_TXN_LSB+:CCP_TXN_W];
      assign ccp_hdat_hid_o[port*CCP_HID_W+:CCP_HID_W] = out_dat[DTX_DAT_HID_LSB+:CCP_HID_W];
      assign ccp_hdat_grant_o[port*CCP_GRANT_W+:CCP_GRANT_W] =
        out_dat[DTX_DAT_GRANT_LSB+:CCP_GRANT_W];
      assign ccp_hdat_ack_cnt_o[port*CCP_ACK_W+:CCP_ACK_W] = out_dat[DTX_DAT_ACK_LSB+:CCP_ACK_W];
      assign ccp_hdat_beat_o[port*EHN_BEAT_IDX_W+:EHN_BEAT_IDX_W] =
        out_dat[DTX_DAT_BEAT_LSB+:EHN_BEAT_IDX_W];
      assign ccp_hdat_data_o[port*EHN_BEAT_W+:EHN_BEAT_W] = out_dat[DTX_DAT_DATA_LSB+:EHN_BEAT_W];
      assign ccp_hdat_poison_o[port] = out_dat[DTX_DAT_POISON_LSB];
      assign ccp_hdat_dpar_o[port*EHN_DAT_PAR_W+:EHN_DAT_PAR_W] =
        out_dat[DTX_DAT_DPAR_LSB+:EHN_DAT_PAR_W];
      assign ccp_hdat_cpar_o[port] = out_dat[DTX_DAT_CPAR_LSB];
    end
  endgenerate

endmodule
