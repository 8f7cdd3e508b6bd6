// ehn_dtx_fwd: forwarded-data lane of direct transfer. Per answering port, beat 0 of an
// answer waits in its own register; when beat 1 is on the port's input, the port requests
// the lane, a round-robin arbiter (ehn_rr_arb) grants one port (or the table's pick of a
// forward completed by a snoop timeout, tp_*) per cycle and the whole line enters the lane
// register. There the entry's forward record is looked up (outside): an answer that no
// pending record awaits from its port is dropped as a stray; otherwise it moves into the
// decided-line register (ehn_dtx_dec) with its flags, and the line address RAM is read. A
// timed-out forward moves as a line delivered to no one, written to memory poisoned unless
// its target was a clean forwarder (MESIF F). The decided line is offered to its destination
// (when routed); once its DAT side is done, a line to be written back moves into the
// write-back register, which drives swb, and the decided line leaves.
// Latency: beat 1 on the input in cycle t: lane register t+1, decided-line register t+2;
// write-back register one cycle after the DAT side is done.
// Handshakes: sd valid/ready: beat 0 ready = registered "beat-0 register empty", beat 1 ready
// = the port's lane grant (from registered requests and sd_valid/sd_beat). swb valid/ready
// from the write-back register. Events (combinational, the owner registers them): done (a
// line left without a write-back, or its write-back was taken), stray, answer taken.
module ehn_dtx_fwd (
  clk,
  rst_n,
  sd_valid_i,
  sd_ready_o,
  sd_opcode_i,
  sd_hid_i,
  sd_beat_i,
  sd_data_i,
  sd_poison_i,
  tp_valid_i,
  tp_trk_i,
  tp_take_o,
  tmo_valid_i,
  tmo_trk_i,
  lk_trk_o,
  lk_pending_i,
  lk_route_i,
  lk_wb_i,
  lk_to_i,
  lk_clean_i,
  lk_port_i,
  lk_ans_ok_i,
  lk_info_i,
  ln_rd_o,
  ln_act_i,
  ans_valid_o,
  req_o,
  word_o,
  take_i,
  pk_valid_o,
  pk_trk_o,
  pk_beat_o,
  pk_data_o,
  pk_poison_o,
  swb_valid_o,
  swb_ready_i,
  swb_trk_o,
  swb_line_o,
  swb_data_o,
  swb_poison_o,
  done_port_o,
  done_trk_o,
  stray_valid_o,
  stray_port_o,
  seen_port_o,
  seen_trk_o,
  cmt_valid_o,
  cmt_trk_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam N_DST = N_CCP + N_IOP + 1;  // destinations: coherent, I/O, atomic
  localparam N_ARB = N_CCP + 1;  // lane requesters: the answering ports, then the timeout pick
  localparam TP = N_CCP;  // the timeout pick's requester index
  localparam IDX_W = $clog2(N_ARB);
  // Decided-line side field:
  // {killed, dirty, timeout completion, write back, target port one-hot}
  localparam SIDE_W = N_CCP + 4;
  localparam SIDE_WB_B = N_CCP;
  localparam SIDE_TMO_B = N_CCP + 1;
  localparam SIDE_DIRTY_B = N_CCP + 2;
  localparam SIDE_KILL_B = N_CCP + 3;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Forwarded data (SNP_CLEAN / SNP_DIRTY beats), one stream per answering port
  input wire [N_CCP-1:0] sd_valid_i;
  output wire [N_CCP-1:0] sd_ready_o;
  input wire [N_CCP*CCP_DAT_OPC_W-1:0] sd_opcode_i;
  input wire [N_CCP*CCP_HID_W-1:0] sd_hid_i;
  input wire [N_CCP-1:0] sd_beat_i;
  input wire [N_CCP*EHN_BEAT_W-1:0] sd_data_i;
  input wire [N_CCP-1:0] sd_poison_i;
  // Pick of a forward record completed by a snoop timeout (from the table)
  input wire tp_valid_i;
  input wire [TRK_W-1:0] tp_trk_i;
  output wire tp_take_o;
  // Snoop timeout of an entry (event): an answer of it not yet delivered is not delivered
  input wire tmo_valid_i;
  input wire [TRK_W-1:0] tmo_trk_i;
  // Forward-record lookup of the lane register's entry (combinational, outside)
  output wire [TRK_W-1:0] lk_trk_o;
  input wire lk_pending_i;
  input wire lk_route_i;
  input wire lk_wb_i;
  input wire lk_to_i;  // pending and timed out
  input wire lk_clean_i;  // the target is a clean forwarder (MESIF F)
  input wire [CCP_PORT_W-1:0] lk_port_i;  // the forward's target port
  // Per port: a line of the port naming the entry is the answer of the entry's snoop now in
  // collection, not a late one of an earlier snoop (the snoop unit's pending snoops)
  input wire [N_CCP-1:0] lk_ans_ok_i;
  input wire [DTX_INFO_W-1:0] lk_info_i;
  // Line address RAM read at lk_trk_o; the word in the next cycle
  output wire ln_rd_o;
  input wire [LINE_W-1:0] ln_act_i;
  // The lane register's answer was accepted (at lk_trk_o): later answers are strays
  output wire ans_valid_o;
  // Offer to the destinations
  output wire [N_DST-1:0] req_o;
  output wire [DTX_Q_W-1:0] word_o;
  input wire take_i;
  // A routed line not taken in two cycles of offer goes to the park, beat 0 then beat 1
  output wire pk_valid_o;
  output wire [TRK_W-1:0] pk_trk_o;
  output wire [EHN_BEAT_IDX_W-1:0] pk_beat_o;
  output wire [EHN_BEAT_W-1:0] pk_data_o;
  output wire pk_poison_o;
  // Memory write-back (from the write-back register)
  output wire swb_valid_o;
  input wire swb_ready_i;
  output wire [TRK_W-1:0] swb_trk_o;
  output wire [LINE_W-1:0] swb_line_o;
  output wire [EHN_LINE_W-1:0] swb_data_o;
  output wire swb_poison_o;
  // Done event, one-hot answering port (all zeros: none): a line left the decided-line
  // register (delivered or dropped) without a write-back, or its write-back was taken on
  // swb; for a timeout completion the port is the forward's target
  output wire [N_CCP-1:0] done_port_o;
  output wire [TRK_W-1:0] done_trk_o;
  // A stray answer, or a late one (dropped by a snoop timeout of its entry), was dropped
  output wire stray_valid_o;
  output wire [CCP_PORT_W-1:0] stray_port_o;
  // An answering port's line left the lane register (taken or dropped as a stray), one-hot
  // port and its entry: it ends the port's pending snoop of the entry in the snoop unit
  output wire [N_CCP-1:0] seen_port_o;
  output wire [TRK_W-1:0] seen_trk_o;
  // Commit (combinational from registers): a routed line's first cycle in the decided-line
  // register without a snoop timeout of its entry. It restarts the entry's snoop timer, so no
  // report meets the line later, and the line is then taken or parked, where no timeout drops
  // it: it is delivered unless its requester is isolated (doc/units/direct_transfer.rst)
  output wire cmt_valid_o;
  output wire [TRK_W-1:0] cmt_trk_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_dtx_fwd: N_CCP must be 1 to 16");
    end
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_n_iop
      $error("ehn_dtx_fwd: N_IOP must be 1 to 8");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_fwd: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_dtx_fwd: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Per answering port: beat-0 register and lane request
  // -------------------------------------------------------------------------
  reg  [           N_CCP-1:0] fw_lo_valid_q;
  reg  [           N_CCP-1:0] fw_lo_valid_d;
  wire [           N_CCP-1:0] fw_lo_load;
  wire [           N_ARB-1:0] fw_req;
  wire [           N_ARB-1:0] fw_gnt;
  wire [           IDX_W-1:0] fw_gnt_idx;
  wire [N_CCP*EHN_BEAT_W-1:0] fw_lo_data;
  wire [           N_CCP-1:0] fw_lo_poison;
  wire [     N_CCP*TRK_W-1:0] fw_lo_trk;
  reg                         fw_ln_valid_q;

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      reg  [EHN_BEAT_W-1:0] lo_data_q;
      reg                   lo_poison_q;
      reg  [     TRK_W-1:0] lo_trk_q;
      wire                  beat1 = sd_beat_i[port];

      assign fw_lo_load[port] = sd_valid_i[port] & ~beat1 & ~fw_lo_valid_q[port];
      // Registered state and the ingress's registered beat only: no path from a DAT link.
      assign fw_req[port]     = fw_lo_valid_q[port] & sd_valid_i[port] & beat1 & ~fw_ln_valid_q;
      assign sd_ready_o[port] = beat1 ? fw_gnt[port] : ~fw_lo_valid_q[port];

      always @(posedge clk) begin
        if (fw_lo_load[port]) begin
          lo_data_q   <= sd_data_i[port*EHN_BEAT_W+:EHN_BEAT_W];
          lo_poison_q <= sd_poison_i[port];
          lo_trk_q    <= sd_hid_i[port*CCP_HID_W+:TRK_W];
        end
      end

      assign fw_lo_data[port*EHN_BEAT_W+:EHN_BEAT_W] = lo_data_q;
      assign fw_lo_poison[port]                      = lo_poison_q;
      assign fw_lo_trk[port*TRK_W+:TRK_W]            = lo_trk_q;
    end
  endgenerate

  // The hid bits above the entry index carry nothing (hid is the zero-extended entry).
  /* verilator lint_off UNUSEDSIGNAL */
  wire fw_unused_hid = ^sd_hid_i;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    fw_lo_valid_d = (fw_lo_valid_q | fw_lo_load) & ~fw_gnt[N_CCP-1:0];
  end

  // The timeout pick requests the lane like a port; its line is taken with the grant.
  assign fw_req[TP] = tp_valid_i & ~fw_ln_valid_q;
  assign tp_take_o  = fw_gnt[TP];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_lo_valid_q <= {N_CCP{1'b0}};
    end else begin
      fw_lo_valid_q <= fw_lo_valid_d;
    end
  end

  // A request implies an empty lane register: every grant is taken.
  ehn_rr_arb #(
    .N(N_ARB)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (fw_req),
    .take_i   (|fw_req),
    .gnt_o    (fw_gnt),
    .gnt_idx_o(fw_gnt_idx)
  );

  // -------------------------------------------------------------------------
  // Lane register: the granted port's line, one-hot AND-OR selects. A timeout completion is
  // a dirty line of zeros with both beats poisoned.
  // -------------------------------------------------------------------------
  reg     [   TRK_W-1:0] fw_sel_trk;
  reg                    fw_sel_dirty;
  reg     [DTX_RL_W-1:0] fw_sel_line;
  integer                sel;

  always @* begin
    fw_sel_trk               = {TRK_W{fw_gnt[TP]}} & tp_trk_i;
    fw_sel_dirty             = fw_gnt[TP];
    fw_sel_line              = {DTX_RL_W{1'b0}};
    fw_sel_line[DTX_RL_P0_B] = fw_gnt[TP];
    fw_sel_line[DTX_RL_P1_B] = fw_gnt[TP];
    for (sel = 0; sel < N_CCP; sel = sel + 1) begin
      fw_sel_trk = fw_sel_trk | ({TRK_W{fw_gnt[sel]}} & fw_lo_trk[sel*TRK_W+:TRK_W]);
      // The opcode of the answer's last beat decides clean or dirty.
      fw_sel_dirty = fw_sel_dirty | (fw_gnt[sel] &
                     (sd_opcode_i[sel*CCP_DAT_OPC_W+:CCP_DAT_OPC_W] == DATC_SNP_DIRTY));
      fw_sel_line = fw_sel_line | ({DTX_RL_W{fw_gnt[sel]}} & {
        sd_poison_i[sel],
        sd_data_i[sel*EHN_BEAT_W+:EHN_BEAT_W],
        fw_lo_poison[sel],
        fw_lo_data[sel*EHN_BEAT_W+:EHN_BEAT_W]
      });
    end
  end

  reg                 fw_ln_valid_d;
  reg  [   N_CCP-1:0] fw_ln_port_q;
  reg                 fw_ln_tmo_q;
  // At N_CCP = 16 the top index bit only names the timeout pick, never a stray's port.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [   IDX_W-1:0] fw_ln_idx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   TRK_W-1:0] fw_ln_trk_q;
  reg                 fw_ln_dirty_q;
  reg  [DTX_RL_W-1:0] fw_ln_line_q;
  wire                fw_ln_load;
  wire                fw_ln_stray;
  wire                fw_ln_ok;
  wire                fw_ln_drop;
  wire                fw_ln_move;
  wire                fw_ln_kill;
  wire                fw_dc_ready;

  // An answer needs a record that waits for one from the answering port (the forward's
  // target: a line of any other port, a late one of a port whose snoop of an earlier
  // allocation timed out included, is a stray) and the snoop unit's word that the port's
  // pending snoop of the entry is this forward (a late answer of the target itself to an
  // earlier snoop is a stray too); a timeout completion needs a record still
  // timed out (a clear since its pick means the entry finished: the completion is dropped).
  // The decided line carries the target port, one-hot (for an answer, the answering port; for
  // a timeout completion, the port whose forward done it gives).
  wire [   N_CCP-1:0] fw_lk_port_oh;
  wire                fw_ln_pend;

  genvar tgt;
  generate
    for (tgt = 0; tgt < N_CCP; tgt = tgt + 1) begin : g_tport
      localparam [CCP_PORT_W-1:0] TGT_IDX = tgt;
      assign fw_lk_port_oh[tgt] = (lk_port_i == TGT_IDX);
    end
  endgenerate

  assign fw_ln_pend  = lk_pending_i & |(fw_lk_port_oh & fw_ln_port_q & lk_ans_ok_i);
  assign fw_ln_load  = |fw_req;
  assign fw_ln_ok    = fw_ln_tmo_q ? lk_to_i : fw_ln_pend;
  assign fw_ln_stray = fw_ln_valid_q & ~fw_ln_tmo_q & ~fw_ln_pend;
  assign fw_ln_drop  = fw_ln_valid_q & fw_ln_tmo_q & ~lk_to_i;
  assign fw_ln_move  = fw_ln_valid_q & fw_ln_ok & fw_dc_ready;
  // A snoop timeout of this entry in the cycle its answer moves: not delivered.
  assign fw_ln_kill  = tmo_valid_i & (tmo_trk_i == fw_ln_trk_q);
  // A timeout completion is a poisoned dirty line written to memory when the silent target
  // was the line's owner; for a clean forwarder (MESIF F) memory's copy is good: the completion
  // writes nothing and only gives the forward done.
  wire fw_ln_dirty = fw_ln_dirty_q & ~(fw_ln_tmo_q & lk_clean_i);
  wire fw_ln_wb = fw_ln_tmo_q ? ~lk_clean_i : (fw_ln_dirty_q & lk_wb_i);

  always @* begin
    fw_ln_valid_d = fw_ln_valid_q;
    if (fw_ln_load) begin
      fw_ln_valid_d = 1'b1;
    end else if (fw_ln_stray | fw_ln_drop | fw_ln_move) begin
      fw_ln_valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_ln_valid_q <= 1'b0;
    end else begin
      fw_ln_valid_q <= fw_ln_valid_d;
    end
  end

  always @(posedge clk) begin
    if (fw_ln_load) begin
      fw_ln_port_q  <= fw_gnt[N_CCP-1:0];
      fw_ln_tmo_q   <= fw_gnt[TP];
      fw_ln_idx_q   <= fw_gnt_idx;
      fw_ln_trk_q   <= fw_sel_trk;
      fw_ln_dirty_q <= fw_sel_dirty;
      fw_ln_line_q  <= fw_sel_line;
    end
  end

  assign lk_trk_o    = fw_ln_trk_q;
  assign seen_port_o = fw_ln_port_q & {N_CCP{fw_ln_stray | (fw_ln_move & ~fw_ln_tmo_q)}};
  assign seen_trk_o  = fw_ln_trk_q;
  assign ln_rd_o     = fw_ln_move;
  assign ans_valid_o = fw_ln_move & ~fw_ln_tmo_q;
  // A stray is an answering port's line (index below N_CCP <= 16): the port field holds it.
  wire [CCP_PORT_W-1:0] fw_ln_port;

  generate
    if (CCP_PORT_W > IDX_W) begin : g_stray_pad
      assign fw_ln_port = {{(CCP_PORT_W - IDX_W) {1'b0}}, fw_ln_idx_q};
    end else begin : g_stray
      assign fw_ln_port = fw_ln_idx_q[CCP_PORT_W-1:0];
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Decided-line register; the line address arrives from the RAMs in its first cycle
  // -------------------------------------------------------------------------
  wire              fw_dc_valid;
  wire              fw_dc_route;
  wire [ N_DST-1:0] fw_dc_dest;
  wire [ TRK_W-1:0] fw_dc_trk;
  wire [SIDE_W-1:0] fw_dc_side;
  wire              fw_dc_leave;
  wire [ N_CCP-1:0] fw_dc_port = fw_dc_side[N_CCP-1:0];
  wire              fw_dc_wb_row = fw_dc_side[SIDE_WB_B];
  wire              fw_dc_dirty = fw_dc_side[SIDE_DIRTY_B];
  wire              fw_dc_wb;
  reg               fw_killed_q;
  wire              fw_dc_tmo = fw_dc_side[SIDE_TMO_B];
  reg               fw_first_q;
  reg  [LINE_W-1:0] fw_addr_q;
  wire [LINE_W-1:0] fw_addr;

  ehn_dtx_dec #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .TRK_DEPTH(TRK_DEPTH),
    .SIDE_W   (SIDE_W)
  ) u_dec (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (fw_ln_valid_q & fw_ln_ok),
    .in_ready_o (fw_dc_ready),
    .in_trk_i   (fw_ln_trk_q),
    .in_line_i  (fw_ln_line_q),
    .in_route_i (lk_route_i & ~fw_ln_tmo_q & ~fw_ln_kill),
    .in_info_i  (lk_info_i),
    .in_side_i  ({fw_ln_kill, fw_ln_dirty, fw_ln_tmo_q, fw_ln_wb, fw_lk_port_oh}),
    .out_valid_o(fw_dc_valid),
    .out_route_o(fw_dc_route),
    .out_dest_o (fw_dc_dest),
    .out_trk_o  (fw_dc_trk),
    .out_word_o (word_o),
    .out_side_o (fw_dc_side),
    .leave_i    (fw_dc_leave)
  );

  // The RAM words are valid only in the decided line's first cycle: keep the address.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_first_q <= 1'b0;
    end else begin
      fw_first_q <= fw_ln_move;
    end
  end

  assign fw_addr = fw_first_q ? ln_act_i : fw_addr_q;

  always @(posedge clk) begin
    if (fw_first_q) begin
      fw_addr_q <= fw_addr;
    end
  end

  // -------------------------------------------------------------------------
  // Leave condition; a line to be written back moves into the write-back register
  // -------------------------------------------------------------------------
  // A line leaves when its DAT side is done (taken, parked, or not routed) and, when it is
  // written back, the write-back register has room: the line's memory side then waits there,
  // so a full write-back buffer in the memory interface holds only the lines to be written
  // and never the lane's other lines. A routed line is offered for two cycles; not taken
  // then, it is written into the park in the next two cycles (beat 0 in the cycle of the
  // second offer's end, beat 1 after), so a destination that stops taking lines holds the
  // lane for at most four cycles. The done of a written-back line comes from the write-back
  // register's handshake; in that cycle a line without write-back stays one cycle more (one
  // done event per cycle).
  reg  fw_dat_done_q;
  reg  fw_dat_done_d;
  reg  fw_age_q;
  reg  fw_age_d;
  reg  fw_pk_hi_q;
  wire fw_pk_lo;
  wire fw_dc_kill;
  wire fw_dat_ok;
  wire fw_swq_room;
  wire fw_swq_hs;
  wire fw_swq_load;
  wire fw_dc_done;
  reg  fw_swq_valid_q;
  reg  fw_swq_valid_d;

  // A snoop timeout of the held line's entry: its DATA side counts as done (not delivered,
  // and not offered in that cycle: the report wins over a take), and a dirty line is written
  // to memory poisoned whatever the row said (the late answer is dropped, its data not used).
  // The report can only meet the line in its first cycle of offer: in that cycle the commit
  // restarts the entry's snoop timer, which cancels a report not yet registered.
  assign fw_dc_kill = tmo_valid_i & (tmo_trk_i == fw_dc_trk) & fw_dc_valid;
  assign fw_dc_wb = fw_dc_wb_row | (fw_dc_dirty & (fw_killed_q | fw_dc_side[SIDE_KILL_B]));
  assign req_o = {N_DST{fw_dc_valid & ~fw_dat_done_q & ~fw_pk_hi_q & ~fw_dc_kill}} & fw_dc_dest;
  assign cmt_valid_o = fw_first_q & fw_dc_valid & fw_dc_route & ~fw_dc_kill;
  assign cmt_trk_o = fw_dc_trk;
  assign fw_pk_lo    = fw_dc_valid & fw_dc_route & ~fw_dat_done_q & ~fw_pk_hi_q & fw_age_q &
                       ~take_i & ~fw_dc_kill;
  assign fw_swq_hs = fw_swq_valid_q & swb_ready_i;
  assign fw_swq_room = ~fw_swq_valid_q | fw_swq_hs;
  assign fw_dat_ok = ~fw_dc_route | fw_dat_done_q | take_i | fw_pk_hi_q;
  assign fw_dc_leave = fw_dc_valid & fw_dat_ok & (fw_dc_wb ? fw_swq_room : ~fw_swq_hs);
  assign fw_swq_load = fw_dc_leave & fw_dc_wb;
  assign fw_dc_done = fw_dc_leave & ~fw_dc_wb;

  always @* begin
    fw_dat_done_d = fw_dat_done_q;
    fw_age_d      = fw_age_q;
    if (fw_dc_leave) begin
      fw_dat_done_d = 1'b0;
      fw_age_d      = 1'b0;
    end else begin
      if (take_i | fw_dc_kill | fw_pk_hi_q) begin
        fw_dat_done_d = 1'b1;
      end
      // The first cycle of offer of a routed line that is not taken.
      if (fw_dc_valid & fw_dc_route & ~fw_dat_done_q) begin
        fw_age_d = 1'b1;
      end
    end
  end

  always @* begin
    fw_swq_valid_d = fw_swq_valid_q;
    if (fw_swq_load) begin
      fw_swq_valid_d = 1'b1;
    end else if (fw_swq_hs) begin
      fw_swq_valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_dat_done_q  <= 1'b0;
      fw_age_q       <= 1'b0;
      fw_pk_hi_q     <= 1'b0;
      fw_killed_q    <= 1'b0;
      fw_swq_valid_q <= 1'b0;
    end else begin
      fw_dat_done_q  <= fw_dat_done_d;
      fw_age_q       <= fw_age_d;
      fw_pk_hi_q     <= fw_pk_lo;
      fw_killed_q    <= ~fw_dc_leave & (fw_killed_q | (fw_dc_kill & ~fw_dat_done_q & ~take_i));
      fw_swq_valid_q <= fw_swq_valid_d;
    end
  end

  // -------------------------------------------------------------------------
  // Write-back register: the line, its address, entry, poison and done port; swb is driven
  // from it. A snoop timeout of its entry while it waits poisons the write.
  // -------------------------------------------------------------------------
  reg  [     TRK_W-1:0] fw_swq_trk_q;
  reg  [    LINE_W-1:0] fw_swq_line_q;
  reg  [EHN_LINE_W-1:0] fw_swq_data_q;
  reg                   fw_swq_poison_q;
  reg                   fw_swq_poison_d;
  reg  [     N_CCP-1:0] fw_swq_port_q;
  wire                  fw_swq_kill;
  wire                  fw_dc_poison;

  assign fw_swq_kill = tmo_valid_i & (tmo_trk_i == fw_swq_trk_q) & fw_swq_valid_q;
  assign fw_dc_poison = word_o[DTX_Q_B1_LSB+DTX_QB_POISON_B] |
                        word_o[DTX_Q_B0_LSB+DTX_QB_POISON_B] | fw_killed_q |
                        fw_dc_side[SIDE_KILL_B] | fw_dc_kill;

  always @* begin
    fw_swq_poison_d = fw_swq_poison_q | fw_swq_kill;
    if (fw_swq_load) begin
      fw_swq_poison_d = fw_dc_poison;
    end
  end

  always @(posedge clk) begin
    if (fw_swq_load | fw_swq_valid_q) begin
      fw_swq_poison_q <= fw_swq_poison_d;
    end
  end

  always @(posedge clk) begin
    if (fw_swq_load) begin
      fw_swq_trk_q <= fw_dc_trk;
      fw_swq_line_q <= fw_addr;
      fw_swq_port_q <= fw_dc_port;
      fw_swq_data_q <= {
        word_o[DTX_Q_B1_LSB+DTX_QB_DATA_LSB+:EHN_BEAT_W],
        word_o[DTX_Q_B0_LSB+DTX_QB_DATA_LSB+:EHN_BEAT_W]
      };
    end
  end

  assign swb_valid_o = fw_swq_valid_q;
  assign swb_trk_o = fw_swq_trk_q;
  assign swb_line_o = fw_swq_line_q;
  assign swb_data_o = fw_swq_data_q;
  assign swb_poison_o = fw_swq_poison_q | fw_swq_kill;

  // Park write: the held line's beats as they would go on the link.
  assign pk_valid_o = fw_pk_lo | fw_pk_hi_q;
  assign pk_trk_o = fw_dc_trk;
  assign pk_beat_o = fw_pk_hi_q;
  assign pk_data_o   = fw_pk_hi_q ? word_o[DTX_Q_B1_LSB+DTX_QB_DATA_LSB+:EHN_BEAT_W] :
                                    word_o[DTX_Q_B0_LSB+DTX_QB_DATA_LSB+:EHN_BEAT_W];
  assign pk_poison_o = fw_pk_hi_q ? word_o[DTX_Q_B1_LSB+DTX_QB_POISON_B] :
                                    word_o[DTX_Q_B0_LSB+DTX_QB_POISON_B];

  assign done_port_o = ({N_CCP{fw_dc_done}} & fw_dc_port) | ({N_CCP{fw_swq_hs}} & fw_swq_port_q);
  assign done_trk_o = fw_swq_hs ? fw_swq_trk_q : fw_dc_trk;

  // Stray and late answers, reported (CCP_ILLEGAL) with the answering port: a stray in the lane
  // register, or an answer dropped by a snoop timeout of its entry in the lane register's move
  // or in the decided-line register before it was delivered (the late answer; its forward done
  // is the one that ends the entry's forward wait, so the snoop unit does not report it).
  // A lane stray and a decided-line kill in one cycle report the lane's port.
  wire                     fw_ln_late;
  wire                     fw_dc_late;
  reg     [CCP_PORT_W-1:0] fw_dc_port_idx;
  integer                  prt_m;

  assign fw_ln_late = fw_ln_move & ~fw_ln_tmo_q & fw_ln_kill;
  assign fw_dc_late = fw_dc_kill & ~fw_dc_tmo & ~fw_dat_done_q & ~fw_dc_side[SIDE_KILL_B];

  always @* begin
    fw_dc_port_idx = {CCP_PORT_W{1'b0}};
    for (prt_m = 0; prt_m < N_CCP; prt_m = prt_m + 1) begin
      fw_dc_port_idx = fw_dc_port_idx | ({CCP_PORT_W{fw_dc_port[prt_m]}} & prt_m[CCP_PORT_W-1:0]);
    end
  end

  assign stray_valid_o = fw_ln_stray | fw_ln_late | fw_dc_late;
  assign stray_port_o  = (fw_ln_stray | fw_ln_late) ? fw_ln_port : fw_dc_port_idx;

endmodule
