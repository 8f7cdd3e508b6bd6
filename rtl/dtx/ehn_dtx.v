// ehn_dtx: direct transfer (doc/units/direct_transfer.rst). Memory read data (md_*, one
// stream per memory port) and forwarded snoop data (sd_*, one stream per coherent port) route
// themselves to their destination: the requester's home-to-client DAT link, an I/O port's
// line stream to the I/O bridge (iod_*) or the atomic unit's line input (at_ln_*). Every
// line is assembled first (memory beat 0 parked by entry in ehn_dtx_mstrm; forwarded beat 0
// held per port in ehn_dtx_fwd, whose lane merges all ports line by line), then looked up in
// the routing table (ehn_dtx_tbl: per tracker entry a memory record and a forward record,
// written by the action) and offered to its destination's own line slot (ehn_dtx_dq,
// ehn_dtx_at). The atomic unit's old line (at_rt_*) waits in a return register of its
// requester's port, a source of that port only. Dirty forwarded lines to be written leave on
// swb_* from the lane's write-back register. Timeouts (tmo_*) drop a memory line not yet
// arrived and complete a silent owner's forward.
// Latency: DATA beat 0 on the link 3 cycles after md beat 1 and 3 cycles after sd beat 1,
// with free slots; tmo_mem_arrived_o from 1 cycle after md beat 1; rd_done / fwd_done pulse
// (registered) one cycle after the line entered its slot, was dropped or was taken on swb_*.
// Handshakes: md_*, sd_*, swb_*, at_ln_*, at_rt_*, ccp_hdat_* valid/ready; iod_* valid only.
// md_ready_o is constant 1; sd_ready_o is a registered flag for beat 0 and the port's lane
// grant for beat 1 (no path from the DAT links or swb_ready_i); at_rt_ready_o is the named
// port's registered "return register empty". Actions, read issues, timeouts, done and stray
// outputs are events.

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
  act_fwd_port_i,
  act_fwd_clean_i,
  act_io_full_i,
  mr_valid_i,
  mr_ready_i,
  mr_trk_i,
  dtx_rd_ok_o,
  tmo_valid_i,
  tmo_kind_i,
  tmo_trk_i,
  iso_i,
  snp_busy_i,
  snp_ans_ok_i,
  md_valid_i,
  md_ready_o,
  md_trk_i,
  md_beat_i,
  md_last_i,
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
  stray_valid_o,
  stray_port_o,
  ans_port_o,
  ans_trk_o,
  tmo_snp_rearm_o,
  tmo_mem_arrived_o,
  cmt_o,
  sent_o,
  at_ln_valid_o,
  at_ln_ready_i,
  at_ln_trk_o,
  at_ln_data_o,
  at_ln_poison_o,
  at_rt_valid_i,
  at_rt_ready_o,
  at_rt_trk_i,
  at_rt_port_i,
  at_rt_txnid_i,
  at_rt_data_i,
  at_rt_poison_i,
  iod_valid_o,
  iod_txnid_o,
  iod_hid_o,
  iod_beat_o,
  iod_data_o,
  iod_poison_o,
  iod_err_o,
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
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter N_MEM = 2;  // memory read-data streams, 1, 2 or 4
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52

  `include "ehn_defs.vh"
  `include "ehn_sm_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  // Line sources: the memory streams, the forwarded-data lane, the lane's park, the atomic
  // unit's old line. Coherent destinations take all of them; I/O and atomic destinations the
  // first N_DSRC.
  localparam N_SRC = N_MEM + 3;
  localparam N_DSRC = N_MEM + 2;
  localparam LANE = N_MEM;  // the forwarded-data lane's source index
  localparam PARK = N_MEM + 1;  // the lane's park
  localparam RT = N_MEM + 2;  // the old-line return's source index
  // Destinations: the coherent ports, the I/O ports, the atomic unit
  localparam N_DST = N_CCP + N_IOP + 1;
  localparam DST_AT = N_CCP + N_IOP;
  localparam [CCP_PORT_W:0] N_CCP_PORTS = N_CCP[CCP_PORT_W:0];
  localparam [CCP_PORT_W:0] N_IOP_PORTS = N_IOP[CCP_PORT_W:0];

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
  input wire [CCP_PORT_W-1:0] act_fwd_port_i;  // the forward's target (with act_fwd_i)
  // The forward's target is the MESIF forwarder (clean: memory's copy is good)
  input wire act_fwd_clean_i;
  // The action's requester is an I/O port whose PutV writes the whole line (the I/O
  // bridge's full-line lookup of act_src_i and act_txnid_i, combinational)
  input wire act_io_full_i;
  // Tracker's memory read issue (observed handshake) and the read admission per coherent port
  input wire mr_valid_i;
  input wire mr_ready_i;
  input wire [TRK_W-1:0] mr_trk_i;
  output wire [N_CCP-1:0] dtx_rd_ok_o;
  // Safety manager's timeout of an entry (event): MEM and SNP kinds act here
  input wire tmo_valid_i;
  input wire [TMO_KIND_W-1:0] tmo_kind_i;
  input wire [TRK_W-1:0] tmo_trk_i;
  // Safety manager's port isolation (level, per coherent port): the port's lines are discarded
  input wire [N_CCP-1:0] iso_i;
  // Snoop collection of the entry not finished (registered level from the snoop unit): an
  // ATOMIC's line waits for it (per entry, in its stream or the lane's park)
  input wire [TRK_DEPTH-1:0] snp_busy_i;
  // The snoop unit's pending snoops ([k*N_CCP + n], registered): a line of port n naming
  // entry k answers entry k's forward now in collection (else it is a late one, a stray)
  input wire [TRK_DEPTH*N_CCP-1:0] snp_ans_ok_i;
  // Memory read data, one stream per memory port
  input wire [N_MEM-1:0] md_valid_i;
  output wire [N_MEM-1:0] md_ready_o;
  input wire [N_MEM*TRK_W-1:0] md_trk_i;
  input wire [N_MEM-1:0] md_beat_i;
  input wire [N_MEM-1:0] md_last_i;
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
  // A forwarded line named no pending forward and was dropped (event, registered)
  output wire stray_valid_o;
  output wire [CCP_PORT_W-1:0] stray_port_o;
  // A forwarded line of port n naming an entry was taken or dropped (event, registered,
  // one-hot or zero): to the snoop unit, whose pending snoop of the entry at port n it ends
  output wire [N_CCP-1:0] ans_port_o;
  output wire [TRK_W-1:0] ans_trk_o;
  // To the safety manager, per entry. Snoop timer restart (combinational from registers,
  // decoded): a forwarded line committed restarts the entry's running snoop timer, so a
  // timeout report not yet registered is cancelled (the snoop unit stops the timer later).
  // Read arrived (level, an OR of the streams' registered complete flags): the entry's memory
  // line is complete in a stream, from the cycle after its beat 1 until the cycle after it
  // leaves; it holds the entry's memory timer stopped.
  output wire [TRK_DEPTH-1:0] tmo_snp_rearm_o;
  output wire [TRK_DEPTH-1:0] tmo_mem_arrived_o;
  // To the tracker (registered, per entry): a line of the entry is committed (taken by its
  // destination, or a forwarded line decided: no timeout drops it any more); a DATA of the
  // entry is on its requester's DAT link (its beat 0 offered: it completes there, isolated
  // or not)
  output wire [TRK_DEPTH-1:0] cmt_o;
  output wire [TRK_DEPTH-1:0] sent_o;
  // Atomic unit: line input (memory or owner data of an ATOMIC), valid/ready
  output wire at_ln_valid_o;
  input wire at_ln_ready_i;
  output wire [TRK_W-1:0] at_ln_trk_o;
  output wire [EHN_LINE_W-1:0] at_ln_data_o;
  output wire at_ln_poison_o;
  // Atomic unit: old line to the requester's DAT link, valid/ready
  input wire at_rt_valid_i;
  output wire at_rt_ready_o;
  input wire [TRK_W-1:0] at_rt_trk_i;
  input wire [CCP_PORT_W-1:0] at_rt_port_i;
  input wire [CCP_TXN_W-1:0] at_rt_txnid_i;
  input wire [EHN_LINE_W-1:0] at_rt_data_i;
  input wire at_rt_poison_i;
  // I/O bridge: line data per I/O port (valid only; the bridge takes every beat)
  output wire [N_IOP-1:0] iod_valid_o;
  output wire [N_IOP*CCP_TXN_W-1:0] iod_txnid_o;
  output wire [N_IOP*CCP_HID_W-1:0] iod_hid_o;
  output wire [N_IOP*EHN_BEAT_IDX_W-1:0] iod_beat_o;
  output wire [N_IOP*EHN_BEAT_W-1:0] iod_data_o;
  output wire [N_IOP-1:0] iod_poison_o;
  output wire [N_IOP-1:0] iod_err_o;
  // Coherent ports: DAT, home to client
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
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_n_iop
      $error("ehn_dtx: N_IOP must be 1 to 8");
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

  // md_last is RLAST: a line is two beats and md_beat names the beat, so routing uses md_beat
  // only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire dtx_unused_in = ^md_last_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // -------------------------------------------------------------------------
  // Atomic destination in use: set once at_ln_ready_i has been high after reset (the atomic
  // unit's ln_ready is high whenever its pipeline is empty). With at_ln_ready_i tied low the
  // flag stays clear and an ATOMIC's line goes to the requester as DATA (GRANT_NONE).
  // -------------------------------------------------------------------------
  reg  dtx_at_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dtx_at_live_q <= 1'b0;
    end else begin
      dtx_at_live_q <= dtx_at_live_q | at_ln_ready_i;
    end
  end

  // -------------------------------------------------------------------------
  // Routing-table write from the action
  // -------------------------------------------------------------------------
  // Memory record: written when memory data is coming (a speculative read, or a read still
  // to be issued); ROUTE when it is what the requester receives, else DROP (owner data, no
  // data, an error outcome). Forward record: written by an action with a forward; route when
  // the requester receives DATA from the owner; write back a dirty answer when the row says
  // so (wb) or when no DATA goes to the requester (the owner's line would be lost).
  // Destination: a coherent requester's DAT link, an I/O requester's line stream, or the
  // atomic unit for an ATOMIC (DATA with GRANT_NONE) while it is in use.
  wire                  dtx_ccp_src;
  wire                  dtx_iop_src;
  wire                  dtx_at_dst;
  wire [DTX_KIND_W-1:0] dtx_kind;
  wire                  dtx_dst_ok;
  wire                  dtx_wr_mem;
  wire                  dtx_wr_mem_route;
  wire                  dtx_wr_fwd;
  wire                  dtx_fwd_data;
  wire                  dtx_wr_fwd_route;
  wire                  dtx_wr_fwd_wb;
  wire [DTX_INFO_W-1:0] dtx_wr_info;

  assign dtx_ccp_src = ~act_src_i[SRC_IO_B] & ({1'b0, act_src_i[CCP_PORT_W-1:0]} < N_CCP_PORTS);
  assign dtx_iop_src = act_src_i[SRC_IO_B] & ({1'b0, act_src_i[CCP_PORT_W-1:0]} < N_IOP_PORTS);
  assign dtx_at_dst = dtx_ccp_src & (act_grant_i == GRANT_NONE) & dtx_at_live_q;
  assign dtx_kind = dtx_at_dst ? DTX_KIND_AT : (dtx_iop_src ? DTX_KIND_IOP : DTX_KIND_CCP);
  assign dtx_dst_ok = dtx_ccp_src | dtx_iop_src;
  assign dtx_wr_mem = act_spec_rd_i | act_mem_rd_i;
  assign dtx_wr_mem_route = (act_data_src_i == DSRC_MEM) & (act_rsp_i == RSPK_DATA) & dtx_dst_ok;
  assign dtx_wr_fwd = (act_fwd_i != SNPK_NONE);
  assign dtx_fwd_data = (act_data_src_i == DSRC_OWNER) & (act_rsp_i == RSPK_DATA);
  assign dtx_wr_fwd_route = dtx_fwd_data & dtx_dst_ok;
  // A forward without data to the requester writes a dirty line to memory (PV3: merged under
  // the PutV's bytes), except for a full-line I/O PutV, whose write replaces every byte.
  assign dtx_wr_fwd_wb = act_snp_wb_i | (~dtx_fwd_data & ~(dtx_iop_src & act_io_full_i));
  assign dtx_wr_info = {
    dtx_kind, act_src_i[CCP_PORT_W-1:0], act_txnid_i, act_grant_i, act_ack_cnt_i
  };

  // Timeouts that act here: MEM (the entry's memory line, which has not arrived or arrived in
  // the report's cycle, is dropped) and SNP (a forwarded line not yet decided is dropped, a
  // forward without an answer is completed). REQ timeouts are reports only.
  wire                       dtx_tmo_mem = tmo_valid_i & (tmo_kind_i == TMO_MEM);
  wire                       dtx_tmo_snp = tmo_valid_i & (tmo_kind_i == TMO_SNP);
  wire                       dtx_tmo = dtx_tmo_mem | dtx_tmo_snp;

  // Timer stops, restarts and commits (doc/units/safety.rst, Timeouts). A memory line
  // complete in its stream holds its entry's memory timer stopped: the safety manager
  // registers no MEM report of the entry from the cycle after beat 1 on, so a MEM report
  // reaches the line in the pick register at most, never a take. A forwarded line decided
  // restarts the entry's snoop timer, which cancels a report in the safety manager's report
  // stage in that cycle, so a report and a take never meet. A memory line is committed when
  // its destination takes it; a forwarded line when it is decided (it is then taken or
  // parked, and a parked line is never dropped by a timeout).
  wire [          N_MEM-1:0] dtx_m_cmt;
  wire [N_MEM*TRK_DEPTH-1:0] dtx_m_ofr_oh;
  wire [N_MEM*TRK_DEPTH-1:0] dtx_m_full;
  wire                       dtx_f_cmt;
  wire [          TRK_W-1:0] dtx_f_cmt_trk;
  wire [      TRK_DEPTH-1:0] dtx_cmt;
  reg  [      TRK_DEPTH-1:0] dtx_cmt_q;

  genvar cmt_g;
  genvar cmt_m;
  generate
    for (cmt_g = 0; cmt_g < TRK_DEPTH; cmt_g = cmt_g + 1) begin : g_cmt
      localparam [TRK_W-1:0] CMT_IDX = cmt_g;
      wire [N_MEM-1:0] ofr_mem;
      wire [N_MEM-1:0] full_mem;
      wire             by_lane;
      for (cmt_m = 0; cmt_m < N_MEM; cmt_m = cmt_m + 1) begin : g_mem
        assign ofr_mem[cmt_m]  = dtx_m_ofr_oh[cmt_m*TRK_DEPTH+cmt_g];
        assign full_mem[cmt_m] = dtx_m_full[cmt_m*TRK_DEPTH+cmt_g];
      end
      assign by_lane                  = dtx_f_cmt & (dtx_f_cmt_trk == CMT_IDX);
      // Whatever the complete line waits for (its action, its destination's room, an
      // ATOMIC's snoops), memory has answered.
      assign tmo_mem_arrived_o[cmt_g] = |full_mem;
      assign tmo_snp_rearm_o[cmt_g]   = by_lane;
      assign dtx_cmt[cmt_g]           = |(ofr_mem & dtx_m_cmt) | by_lane;
    end
  endgenerate


  reg  [           N_MEM-1:0] dtx_rd_done_q;
  reg  [     N_MEM*TRK_W-1:0] dtx_rd_done_trk_q;
  reg  [           N_CCP-1:0] dtx_fd_port_q;
  reg  [           TRK_W-1:0] dtx_fd_trk_q;
  wire [ N_MEM*TRK_DEPTH-1:0] dtx_m_oh;
  wire [           N_MEM-1:0] dtx_m_route;
  wire [           N_DST-1:0] dtx_room;
  wire [       TRK_DEPTH-1:0] dtx_m_ok;
  wire [       TRK_DEPTH-1:0] dtx_pk_room;
  wire [       TRK_DEPTH-1:0] dtx_pk_oh;
  wire [      DTX_INFO_W-1:0] dtx_pk_info;
  wire                        dtx_pk_route;
  wire [N_MEM*DTX_INFO_W-1:0] dtx_m_info;
  wire [           TRK_W-1:0] dtx_f_trk;
  wire                        dtx_f_pending;
  wire                        dtx_f_route;
  wire                        dtx_f_wb;
  wire                        dtx_f_to;
  wire                        dtx_f_clean;
  wire [      CCP_PORT_W-1:0] dtx_f_port;
  wire [           N_CCP-1:0] dtx_f_ans_ok;
  wire [      DTX_INFO_W-1:0] dtx_f_info;
  wire                        dtx_ln_rd;
  wire [          LINE_W-1:0] dtx_ln_act;
  wire                        dtx_ans;
  wire                        dtx_tp_valid;
  wire [           TRK_W-1:0] dtx_tp_trk;
  wire                        dtx_tp_take;

  ehn_dtx_tbl #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .TRK_DEPTH(TRK_DEPTH),
    .N_MEM    (N_MEM),
    .INFO_W   (DTX_INFO_W),
    .LINE_W   (LINE_W),
    .PORT_W   (CCP_PORT_W)
  ) u_tbl (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid_i    (act_valid_i),
    .wr_trk_i      (act_trk_i),
    .wr_mem_i      (dtx_wr_mem),
    .wr_mem_route_i(dtx_wr_mem_route),
    .wr_fwd_i      (dtx_wr_fwd),
    .wr_fwd_route_i(dtx_wr_fwd_route),
    .wr_fwd_wb_i   (dtx_wr_fwd_wb),
    .wr_fwd_clean_i(act_fwd_clean_i),
    .wr_info_i     (dtx_wr_info),
    .wr_line_i     (act_line_i),
    .wr_port_i     (act_fwd_port_i),
    .tmo_valid_i   (dtx_tmo),
    .tmo_snp_i     (dtx_tmo_snp),
    .tmo_trk_i     (tmo_trk_i),
    .ans_valid_i   (dtx_ans),
    .ans_trk_i     (dtx_f_trk),
    .rdiss_valid_i (mr_valid_i & mr_ready_i),
    .rdiss_trk_i   (mr_trk_i),
    .mclr_valid_i  (dtx_rd_done_q),
    .mclr_trk_i    (dtx_rd_done_trk_q),
    .fclr_valid_i  (|dtx_fd_port_q),
    .fclr_trk_i    (dtx_fd_trk_q),
    .room_i        (dtx_room),
    .iso_i         (iso_i),
    .snp_busy_i    (snp_busy_i),
    .ok_o          (dtx_m_ok),
    .room_o        (dtx_pk_room),
    .prd_oh_i      (dtx_pk_oh),
    .prd_info_o    (dtx_pk_info),
    .prd_route_o   (dtx_pk_route),
    .mrd_oh_i      (dtx_m_oh),
    .mrd_route_o   (dtx_m_route),
    .mrd_info_o    (dtx_m_info),
    .frd_trk_i     (dtx_f_trk),
    .frd_pending_o (dtx_f_pending),
    .frd_route_o   (dtx_f_route),
    .frd_wb_o      (dtx_f_wb),
    .frd_to_o      (dtx_f_to),
    .frd_clean_o   (dtx_f_clean),
    .frd_port_o    (dtx_f_port),
    .snp_ans_ok_i  (snp_ans_ok_i),
    .frd_ans_ok_o  (dtx_f_ans_ok),
    .frd_info_o    (dtx_f_info),
    .lrd_en_i      (dtx_ln_rd),
    .lrd_act_line_o(dtx_ln_act),
    .tp_valid_o    (dtx_tp_valid),
    .tp_trk_o      (dtx_tp_trk),
    .tp_take_i     (dtx_tp_take)
  );

  // -------------------------------------------------------------------------
  // Read admission: every memory read has its line slot (its entry's words in the stream's
  // park RAMs), so every coherent port may always be issued one more read: a constant, the
  // value of a register that would hold a per-port slot count.
  // -------------------------------------------------------------------------
  assign dtx_rd_ok_o = {N_CCP{1'b1}};

  // -------------------------------------------------------------------------
  // Line sources: memory streams 0 .. N_MEM-1, the forwarded-data lane, the old-line return.
  // -------------------------------------------------------------------------
  // The old-line return names only coherent destinations: its I/O and atomic bits stay 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   N_SRC*N_DST-1:0] dtx_req;  // [s*N_DST + d]: source s offers a line to destination d
  wire [         N_SRC-1:0] dtx_take;  // the old-line return's take is per port
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   N_SRC*N_DST-1:0] dtx_take_by;  // [s*N_DST + d]: destination d takes source s's line
  wire [N_DSRC*DTX_Q_W-1:0] dtx_word;  // the old-line return's words are per port
  wire [         N_MEM-1:0] dtx_m_done;
  wire [   N_MEM*TRK_W-1:0] dtx_m_done_trk;

  genvar strm;
  genvar port;
  generate
    for (strm = 0; strm < N_SRC; strm = strm + 1) begin : g_take
      assign dtx_take[strm] = |dtx_take_by[strm*N_DST+:N_DST];
    end

    for (strm = 0; strm < N_MEM; strm = strm + 1) begin : g_mstrm
      ehn_dtx_mstrm #(
        .N_CCP    (N_CCP),
        .N_IOP    (N_IOP),
        .TRK_DEPTH(TRK_DEPTH)
      ) u_mstrm (
        .clk         (clk),
        .rst_n       (rst_n),
        .md_valid_i  (md_valid_i[strm]),
        .md_ready_o  (md_ready_o[strm]),
        .md_trk_i    (md_trk_i[strm*TRK_W+:TRK_W]),
        .md_beat_i   (md_beat_i[strm]),
        .md_data_i   (md_data_i[strm*EHN_BEAT_W+:EHN_BEAT_W]),
        .md_poison_i (md_poison_i[strm]),
        .tmo_valid_i (dtx_tmo_mem),
        .tmo_trk_i   (tmo_trk_i),
        .ok_i        (dtx_m_ok),
        .lk_oh_o     (dtx_m_oh[strm*TRK_DEPTH+:TRK_DEPTH]),
        .lk_route_i  (dtx_m_route[strm]),
        .lk_info_i   (dtx_m_info[strm*DTX_INFO_W+:DTX_INFO_W]),
        .req_o       (dtx_req[strm*N_DST+:N_DST]),
        .word_o      (dtx_word[strm*DTX_Q_W+:DTX_Q_W]),
        .take_i      (dtx_take[strm]),
        .done_valid_o(dtx_m_done[strm]),
        .done_trk_o  (dtx_m_done_trk[strm*TRK_W+:TRK_W]),
        .ofr_oh_o    (dtx_m_ofr_oh[strm*TRK_DEPTH+:TRK_DEPTH]),
        .cmt_valid_o (dtx_m_cmt[strm]),
        .full_o      (dtx_m_full[strm*TRK_DEPTH+:TRK_DEPTH])
      );
    end
  endgenerate

  wire [         N_CCP-1:0] dtx_fd_port;
  wire [         TRK_W-1:0] dtx_fd_trk;
  wire                      dtx_pk_valid;
  wire [         TRK_W-1:0] dtx_pk_trk;
  wire [EHN_BEAT_IDX_W-1:0] dtx_pk_beat;
  wire [    EHN_BEAT_W-1:0] dtx_pk_data;
  wire                      dtx_pk_poison;
  wire                      dtx_stray;
  wire [         N_CCP-1:0] dtx_seen_port;
  wire [         TRK_W-1:0] dtx_seen_trk;
  wire [    CCP_PORT_W-1:0] dtx_stray_port;

  ehn_dtx_fwd #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W)
  ) u_fwd (
    .clk          (clk),
    .rst_n        (rst_n),
    .sd_valid_i   (sd_valid_i),
    .sd_ready_o   (sd_ready_o),
    .sd_opcode_i  (sd_opcode_i),
    .sd_hid_i     (sd_hid_i),
    .sd_beat_i    (sd_beat_i),
    .sd_data_i    (sd_data_i),
    .sd_poison_i  (sd_poison_i),
    .tp_valid_i   (dtx_tp_valid),
    .tp_trk_i     (dtx_tp_trk),
    .tp_take_o    (dtx_tp_take),
    .tmo_valid_i  (dtx_tmo_snp),
    .tmo_trk_i    (tmo_trk_i),
    .lk_trk_o     (dtx_f_trk),
    .lk_pending_i (dtx_f_pending),
    .lk_route_i   (dtx_f_route),
    .lk_wb_i      (dtx_f_wb),
    .lk_to_i      (dtx_f_to),
    .lk_clean_i   (dtx_f_clean),
    .lk_port_i    (dtx_f_port),
    .lk_ans_ok_i  (dtx_f_ans_ok),
    .lk_info_i    (dtx_f_info),
    .ln_rd_o      (dtx_ln_rd),
    .ln_act_i     (dtx_ln_act),
    .ans_valid_o  (dtx_ans),
    .req_o        (dtx_req[LANE*N_DST+:N_DST]),
    .word_o       (dtx_word[LANE*DTX_Q_W+:DTX_Q_W]),
    .take_i       (dtx_take[LANE]),
    .pk_valid_o   (dtx_pk_valid),
    .pk_trk_o     (dtx_pk_trk),
    .pk_beat_o    (dtx_pk_beat),
    .pk_data_o    (dtx_pk_data),
    .pk_poison_o  (dtx_pk_poison),
    .swb_valid_o  (swb_valid_o),
    .swb_ready_i  (swb_ready_i),
    .swb_trk_o    (swb_trk_o),
    .swb_line_o   (swb_line_o),
    .swb_data_o   (swb_data_o),
    .swb_poison_o (swb_poison_o),
    .done_port_o  (dtx_fd_port),
    .done_trk_o   (dtx_fd_trk),
    .stray_valid_o(dtx_stray),
    .stray_port_o (dtx_stray_port),
    .seen_port_o  (dtx_seen_port),
    .seen_trk_o   (dtx_seen_trk),
    .cmt_valid_o  (dtx_f_cmt),
    .cmt_trk_o    (dtx_f_cmt_trk)
  );

  // -------------------------------------------------------------------------
  // The lane's park: forwarded lines their destination did not take, parked by entry and
  // offered again when the destination has room (the memory stream's module; the record it
  // looks up is the entry's destination fields, routed unless the requester is isolated). The
  // forward was done when the line was parked, so nothing waits for the park's done. A parked
  // line was committed when it was decided: no timeout drops it (a later snoop timeout of the
  // entry is another target's missing Inv-Ack, counted as given), so the park takes no timeout
  // report.
  // -------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 dtx_pk_md_ready;  // constant 1
  wire                 dtx_pk_done;
  wire [    TRK_W-1:0] dtx_pk_done_trk;
  // A parked line's forward was done (the snoop timer stopped) and its line committed when
  // decided: its offers commit nothing.
  wire [TRK_DEPTH-1:0] dtx_pk_ofr_oh;
  wire                 dtx_pk_cmt;
  wire [TRK_DEPTH-1:0] dtx_pk_full;  // the park's lines wait on room alone
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_dtx_mstrm #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_park (
    .clk         (clk),
    .rst_n       (rst_n),
    .md_valid_i  (dtx_pk_valid),
    .md_ready_o  (dtx_pk_md_ready),
    .md_trk_i    (dtx_pk_trk),
    .md_beat_i   (dtx_pk_beat),
    .md_data_i   (dtx_pk_data),
    .md_poison_i (dtx_pk_poison),
    .tmo_valid_i (1'b0),
    .tmo_trk_i   (tmo_trk_i),
    .ok_i        (dtx_pk_room),
    .lk_oh_o     (dtx_pk_oh),
    .lk_route_i  (dtx_pk_route),
    .lk_info_i   (dtx_pk_info),
    .req_o       (dtx_req[PARK*N_DST+:N_DST]),
    .word_o      (dtx_word[PARK*DTX_Q_W+:DTX_Q_W]),
    .take_i      (dtx_take[PARK]),
    .done_valid_o(dtx_pk_done),
    .done_trk_o  (dtx_pk_done_trk),
    .ofr_oh_o    (dtx_pk_ofr_oh),
    .cmt_valid_o (dtx_pk_cmt),
    .full_o      (dtx_pk_full)
  );

  // -------------------------------------------------------------------------
  // Old-line return of the atomic unit: formatted as DATA (GRANT_NONE, ack count 0, hid =
  // the entry) into a return register of its requester's port, offered to that port's slot
  // only, so a requester that stops taking DAT holds only its own register. at_rt_ready_o
  // is the named port's "register empty" (registered): a port takes a return every other
  // cycle, the rate of its DAT link.
  // -------------------------------------------------------------------------
  wire [DTX_Q_W-1:0] dtx_rt_in_word;
  reg  [  N_CCP-1:0] dtx_rt_valid_q;
  reg  [  N_CCP-1:0] dtx_rt_valid_d;
  wire [  N_CCP-1:0] dtx_rt_port_oh;
  wire [  N_CCP-1:0] dtx_rt_load;
  wire [  N_CCP-1:0] dtx_rt_leave;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  N_DST-1:0] dtx_rt_dest;  // the port is the register's own
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_dtx_word #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_rt_word (
    .trk_i(at_rt_trk_i),
    .line_i({
      at_rt_poison_i,
      at_rt_data_i[EHN_LINE_W-1:EHN_BEAT_W],
      at_rt_poison_i,
      at_rt_data_i[EHN_BEAT_W-1:0]
    }),
    .route_i(1'b1),
    .info_i({DTX_KIND_CCP, at_rt_port_i, at_rt_txnid_i, GRANT_NONE, {CCP_ACK_W{1'b0}}}),
    .dest_o(dtx_rt_dest),
    .word_o(dtx_rt_in_word)
  );

  assign at_rt_ready_o = |(dtx_rt_port_oh & ~dtx_rt_valid_q);

  always @* begin
    dtx_rt_valid_d = (dtx_rt_valid_q & ~dtx_rt_leave) | dtx_rt_load;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dtx_rt_valid_q <= {N_CCP{1'b0}};
    end else begin
      dtx_rt_valid_q <= dtx_rt_valid_d;
    end
  end

  wire [N_CCP*DTX_Q_W-1:0] dtx_rt_word;

  genvar rtp;
  generate
    for (rtp = 0; rtp < N_CCP; rtp = rtp + 1) begin : g_rt
      localparam [CCP_PORT_W-1:0] RT_PORT = rtp;
      reg [DTX_Q_W-1:0] word_q;

      assign dtx_rt_port_oh[rtp]   = (at_rt_port_i == RT_PORT);
      assign dtx_rt_load[rtp]      = at_rt_valid_i & dtx_rt_port_oh[rtp] & ~dtx_rt_valid_q[rtp];
      // An isolated port's return is discarded here (never offered), like its other lines.
      assign dtx_rt_leave[rtp]     = dtx_take_by[RT*N_DST+rtp] | (dtx_rt_valid_q[rtp] & iso_i[rtp]);
      assign dtx_req[RT*N_DST+rtp] = dtx_rt_valid_q[rtp] & ~iso_i[rtp];

      always @(posedge clk) begin
        if (dtx_rt_load[rtp]) begin
          word_q <= dtx_rt_in_word;
        end
      end

      assign dtx_rt_word[rtp*DTX_Q_W+:DTX_Q_W] = word_q;
    end
  endgenerate

  // The return names only coherent destinations.
  assign dtx_req[RT*N_DST+N_CCP+:N_IOP+1] = {(N_IOP + 1) {1'b0}};

  // -------------------------------------------------------------------------
  // Done and stray events (registered); the table records are cleared from them
  // -------------------------------------------------------------------------
  reg                  dtx_stray_q;
  reg [CCP_PORT_W-1:0] dtx_stray_port_q;
  reg [     N_CCP-1:0] dtx_seen_port_q;
  reg [     TRK_W-1:0] dtx_seen_trk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dtx_rd_done_q   <= {N_MEM{1'b0}};
      dtx_fd_port_q   <= {N_CCP{1'b0}};
      dtx_stray_q     <= 1'b0;
      dtx_seen_port_q <= {N_CCP{1'b0}};
    end else begin
      dtx_rd_done_q   <= dtx_m_done;
      dtx_fd_port_q   <= dtx_fd_port;
      dtx_stray_q     <= dtx_stray;
      dtx_seen_port_q <= dtx_seen_port;
    end
  end

  always @(posedge clk) begin
    dtx_fd_trk_q     <= dtx_fd_trk;
    dtx_stray_port_q <= dtx_stray_port;
    dtx_seen_trk_q   <= dtx_seen_trk;
  end

  generate
    for (strm = 0; strm < N_MEM; strm = strm + 1) begin : g_mdone
      always @(posedge clk) begin
        if (dtx_m_done[strm]) begin
          dtx_rd_done_trk_q[strm*TRK_W+:TRK_W] <= dtx_m_done_trk[strm*TRK_W+:TRK_W];
        end
      end
    end
    for (port = 0; port < N_CCP; port = port + 1) begin : g_fdone
      assign fwd_done_valid_o[port]            = dtx_fd_port_q[port];
      assign fwd_done_trk_o[port*TRK_W+:TRK_W] = dtx_fd_trk_q;
    end
  endgenerate

  assign rd_done_valid_o = dtx_rd_done_q;
  assign rd_done_trk_o   = dtx_rd_done_trk_q;
  assign stray_valid_o   = dtx_stray_q;
  assign stray_port_o    = dtx_stray_port_q;
  assign ans_port_o      = dtx_seen_port_q;
  assign ans_trk_o       = dtx_seen_trk_q;

  // -------------------------------------------------------------------------
  // Per coherent port: line slot and DAT link (sources: streams, lane, old-line return)
  // -------------------------------------------------------------------------
  wire [N_CCP-1:0] dtx_live;  // a line's beat 0 is on port p's link for the first time

  genvar src;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      wire [N_SRC-1:0] req;
      wire [N_SRC-1:0] take;

      for (src = 0; src < N_SRC; src = src + 1) begin : g_src
        assign req[src]                    = dtx_req[src*N_DST+port];
        assign dtx_take_by[src*N_DST+port] = take[src];
      end

      ehn_dtx_dq #(
        .N_SRC(N_SRC)
      ) u_dq (
        .clk          (clk),
        .rst_n        (rst_n),
        .req_i        (req),
        .word_i       ({dtx_rt_word[port*DTX_Q_W+:DTX_Q_W], dtx_word}),
        .take_o       (take),
        .room_o       (dtx_room[port]),
        .drop_i       (iso_i[port]),
        .live_o       (dtx_live[port]),
        .out_valid_o  (ccp_hdat_valid_o[port]),
        .out_ready_i  (ccp_hdat_ready_i[port]),
        .out_txnid_o  (ccp_hdat_txnid_o[port*CCP_TXN_W+:CCP_TXN_W]),
        .out_hid_o    (ccp_hdat_hid_o[port*CCP_HID_W+:CCP_HID_W]),
        .out_grant_o  (ccp_hdat_grant_o[port*CCP_GRANT_W+:CCP_GRANT_W]),
        .out_ack_cnt_o(ccp_hdat_ack_cnt_o[port*CCP_ACK_W+:CCP_ACK_W]),
        .out_beat_o   (ccp_hdat_beat_o[port*EHN_BEAT_IDX_W+:EHN_BEAT_IDX_W]),
        .out_data_o   (ccp_hdat_data_o[port*EHN_BEAT_W+:EHN_BEAT_W]),
        .out_poison_o (ccp_hdat_poison_o[port]),
        .out_dpar_o   (ccp_hdat_dpar_o[port*EHN_DAT_PAR_W+:EHN_DAT_PAR_W]),
        .out_cpar_o   (ccp_hdat_cpar_o[port])
      );

      assign ccp_hdat_opcode_o[port*CCP_DAT_OPC_W+:CCP_DAT_OPC_W] = DATH_DATA;
      assign ccp_hdat_err_o[port]                                 = 1'b0;
    end

    // -----------------------------------------------------------------------
    // Per I/O port: line slot and line stream to the I/O bridge, which takes every beat
    // (sources: streams, lane)
    // -----------------------------------------------------------------------
    for (port = 0; port < N_IOP; port = port + 1) begin : g_iop
      localparam DST = N_CCP + port;
      wire [       N_DSRC-1:0] req;
      wire [       N_DSRC-1:0] take;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  CCP_GRANT_W-1:0] grant;  // a DAT-link field: the bridge's stream has none
      wire [    CCP_ACK_W-1:0] ack_cnt;
      wire [EHN_DAT_PAR_W-1:0] dpar;
      wire                     cpar;
      wire                     live;  // the bridge takes every beat and is never isolated
      /* verilator lint_on UNUSEDSIGNAL */

      for (src = 0; src < N_DSRC; src = src + 1) begin : g_src
        assign req[src]                   = dtx_req[src*N_DST+DST];
        assign dtx_take_by[src*N_DST+DST] = take[src];
      end
      assign dtx_take_by[RT*N_DST+DST] = 1'b0;

      ehn_dtx_dq #(
        .N_SRC(N_DSRC)
      ) u_dq (
        .clk          (clk),
        .rst_n        (rst_n),
        .req_i        (req),
        .word_i       (dtx_word),
        .take_o       (take),
        .room_o       (dtx_room[DST]),
        .drop_i       (1'b0),
        .live_o       (live),
        .out_valid_o  (iod_valid_o[port]),
        .out_ready_i  (1'b1),
        .out_txnid_o  (iod_txnid_o[port*CCP_TXN_W+:CCP_TXN_W]),
        .out_hid_o    (iod_hid_o[port*CCP_HID_W+:CCP_HID_W]),
        .out_grant_o  (grant),
        .out_ack_cnt_o(ack_cnt),
        .out_beat_o   (iod_beat_o[port*EHN_BEAT_IDX_W+:EHN_BEAT_IDX_W]),
        .out_data_o   (iod_data_o[port*EHN_BEAT_W+:EHN_BEAT_W]),
        .out_poison_o (iod_poison_o[port]),
        .out_dpar_o   (dpar),
        .out_cpar_o   (cpar)
      );

      assign iod_err_o[port] = 1'b0;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // DATA on the requester's link, per entry: the slot's hid names the entry. The tracker sends
  // no isolation RSPH_ERR for such an entry: the line completes on the link. Registered with
  // the commits above.
  // -------------------------------------------------------------------------
  wire [TRK_DEPTH-1:0] dtx_sent;
  reg  [TRK_DEPTH-1:0] dtx_sent_q;

  genvar snt_g;
  generate
    for (snt_g = 0; snt_g < TRK_DEPTH; snt_g = snt_g + 1) begin : g_sent
      localparam [TRK_W-1:0] SNT_IDX = snt_g;
      wire [N_CCP-1:0] by_port;
      for (port = 0; port < N_CCP; port = port + 1) begin : g_port
        assign by_port[port] = dtx_live[port] & (ccp_hdat_hid_o[port*CCP_HID_W+:TRK_W] == SNT_IDX);
      end
      assign dtx_sent[snt_g] = |by_port;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dtx_cmt_q  <= {TRK_DEPTH{1'b0}};
      dtx_sent_q <= {TRK_DEPTH{1'b0}};
    end else begin
      dtx_cmt_q  <= dtx_cmt;
      dtx_sent_q <= dtx_sent;
    end
  end

  assign cmt_o  = dtx_cmt_q;
  assign sent_o = dtx_sent_q;

  // -------------------------------------------------------------------------
  // Atomic unit's line input (sources: streams, the lane's park)
  // -------------------------------------------------------------------------
  wire [N_DSRC-1:0] dtx_at_req;
  wire [N_DSRC-1:0] dtx_at_take;

  // The lane's lines for the atomic unit are never offered to it: an AT3 line is in the lane
  // while its forward is not yet done, so the entry's snoop collection is never finished
  // then; the line goes to the lane's park, where it waits by entry (room by the table).
  generate
    for (src = 0; src < N_DSRC; src = src + 1) begin : g_at_src
      if (src == LANE) begin : g_lane
        assign dtx_at_req[src] = 1'b0;
      end else begin : g_other
        assign dtx_at_req[src] = dtx_req[src*N_DST+DST_AT];
      end
      assign dtx_take_by[src*N_DST+DST_AT] = dtx_at_take[src];
    end
  endgenerate
  assign dtx_take_by[RT*N_DST+DST_AT] = 1'b0;

  ehn_dtx_at #(
    .N_SRC    (N_DSRC),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_at (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (dtx_at_req),
    .word_i     (dtx_word),
    .take_o     (dtx_at_take),
    .room_o     (dtx_room[DST_AT]),
    .ln_valid_o (at_ln_valid_o),
    .ln_ready_i (at_ln_ready_i),
    .ln_trk_o   (at_ln_trk_o),
    .ln_data_o  (at_ln_data_o),
    .ln_poison_o(at_ln_poison_o)
  );

endmodule
