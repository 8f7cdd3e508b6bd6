// ehn_snp: snoop issue and collection (doc/units/snoop.rst).
// Issue: a protocol-engine action with a forward or invalidations writes, in its own cycle,
// one snoop into the queue (ehn_snp_q) of every target port: Inv for each port of
// act_inv_mask_i, Fwd-GetS or Fwd-GetM for act_fwd_port_i, hid = act_trk_i, addr = the line.
// Each port's queue is a FIFO in action order and its output is the port's SNP link. A
// queue holds one snoop per tracker entry, so lookups never wait for snoop space and a
// client that stalls its SNP link holds only its own snoops; a snoop that still finds its
// queue full (stale snoops of timed-out entries) is not queued and times its entry out. A
// late answer of a timed-out snoop is counted off, never taken for a later one (ans_ok_o).
// Collection (ehn_snp_col): per tracker entry, the Inv-Acks and forward data still expected,
// and the Inv-Acks to relay to the requester; relays (ehn_snp_rly) leave one per cycle on
// rly_* (relay credits per port: rly_crd_ret_i); done_o[k] pulses once when entry k's
// collection is finished (busy_o[k] high from its load until then).
// Safety: snoops to an isolated port (iso_i) are not sent and count as answered; relays are
// dropped as rly_kill_i (request answered RSPH_ERR) and rly_stop_i say; the snoop timer's
// events go to the safety manager, whose SNP timeout (tmo_err_*) counts missing answers as given.
// Latency: action in cycle t, snoop valid on an idle SNP link in t+1; an INV_ACK event in t,
// its relay valid on rly_* in t+3 at the earliest; last answer in t, done_o in t+2.
// Handshakes: actions and answers are events (no ready); SNP links and rly_* are valid/ready
// with valid and payload held until ready; rly_ready_i may depend on rly_port_o.

module ehn_snp (
  clk,
  rst_n,
  act_valid_i,
  act_trk_i,
  act_src_i,
  act_txnid_i,
  act_line_i,
  act_fwd_i,
  act_fwd_port_i,
  act_inv_mask_i,
  act_rsp_i,
  act_ack_cnt_i,
  ccp_snp_valid_o,
  ccp_snp_ready_i,
  ccp_snp_opcode_o,
  ccp_snp_hid_o,
  ccp_snp_addr_o,
  ccp_snp_par_o,
  snp_rsp_valid_i,
  snp_rsp_opcode_i,
  snp_rsp_trk_i,
  fwd_done_valid_i,
  fwd_done_trk_i,
  ans_port_i,
  ans_trk_i,
  ans_ok_o,
  rly_valid_o,
  rly_ready_i,
  rly_crd_ret_i,
  rly_crd_ok_o,
  rly_stop_i,
  rly_kill_i,
  rly_port_o,
  rly_txnid_o,
  rly_hid_o,
  done_o,
  busy_o,
  iso_i,
  tmo_err_valid_i,
  tmo_err_kind_i,
  tmo_err_trk_i,
  tmo_start_o,
  tmo_stop_o,
  tmo_now_o,
  ent_port_o,
  flt_illegal_o,
  flt_illegal_port_o,
  flt_illegal_trk_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_sm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam INFO_W = CCP_PORT_W + CCP_TXN_W;  // relay destination: {port, txnid}
  localparam [CCP_PORT_W:0] N_CCP_PORTS = N_CCP[CCP_PORT_W:0];

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Protocol-engine action (event, fields valid with act_valid_i)
  input wire act_valid_i;
  input wire [TRK_W-1:0] act_trk_i;
  input wire [SRC_W-1:0] act_src_i;
  input wire [CCP_TXN_W-1:0] act_txnid_i;
  input wire [LINE_W-1:0] act_line_i;
  input wire [SNPK_W-1:0] act_fwd_i;
  input wire [CCP_PORT_W-1:0] act_fwd_port_i;
  input wire [N_CCP-1:0] act_inv_mask_i;
  input wire [RSPK_W-1:0] act_rsp_i;
  input wire [CCP_ACK_W-1:0] act_ack_cnt_i;  // Inv-Acks the requester waits for
  // Coherent ports: SNP, home to client
  output wire [N_CCP-1:0] ccp_snp_valid_o;
  input wire [N_CCP-1:0] ccp_snp_ready_i;
  output wire [N_CCP*CCP_SNP_OPC_W-1:0] ccp_snp_opcode_o;
  output wire [N_CCP*CCP_HID_W-1:0] ccp_snp_hid_o;
  output wire [N_CCP*PA_W-1:0] ccp_snp_addr_o;
  output wire [N_CCP-1:0] ccp_snp_par_o;
  // INV_ACK and SNP_ACK from the client-to-home RSP intake, one per port (events)
  input wire [N_CCP-1:0] snp_rsp_valid_i;
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] snp_rsp_opcode_i;
  input wire [N_CCP*TRK_W-1:0] snp_rsp_trk_i;
  // Forwarded line delivered, from direct transfer, per answering port (events)
  input wire [N_CCP-1:0] fwd_done_valid_i;
  input wire [N_CCP*TRK_W-1:0] fwd_done_trk_i;
  // Forwarded line of port n naming an entry, seen by direct transfer (registered event,
  // one-hot or zero), and per entry and port whether such a line is the collection's answer
  input wire [N_CCP-1:0] ans_port_i;
  input wire [TRK_W-1:0] ans_trk_i;
  output wire [TRK_DEPTH*N_CCP-1:0] ans_ok_o;
  // Relayed Inv-Acks toward the home-to-client RSP output (registered)
  output wire rly_valid_o;
  input wire rly_ready_i;
  input wire [N_CCP-1:0] rly_crd_ret_i;  // a relay left port n's relay queue (event)
  output wire [N_CCP-1:0] rly_crd_ok_o;  // registered: port n has two relay credits or more
  input wire [N_CCP-1:0] rly_stop_i;  // tracker: port n has stopped taking RSP
  input wire [TRK_DEPTH-1:0] rly_kill_i;  // tracker: entry k's requester was answered RSPH_ERR
  output wire [CCP_PORT_W-1:0] rly_port_o;
  output wire [CCP_TXN_W-1:0] rly_txnid_o;
  output wire [CCP_HID_W-1:0] rly_hid_o;
  // Collection finished, per tracker entry (registered pulses)
  output wire [TRK_DEPTH-1:0] done_o;
  // Collection not finished, per tracker entry (registered level; direct transfer holds an
  // ATOMIC's line until it falls)
  output wire [TRK_DEPTH-1:0] busy_o;
  // Safety manager: isolated ports (HN_ISO) and the timeout report
  input wire [N_CCP-1:0] iso_i;
  input wire tmo_err_valid_i;
  input wire [TMO_KIND_W-1:0] tmo_err_kind_i;
  input wire [TRK_W-1:0] tmo_err_trk_i;
  // Snoop timer events and records, per tracker entry (doc/units/safety.rst, Timeouts)
  output wire [TRK_DEPTH-1:0] tmo_start_o;  // registered pulse: the entry waits for answers
  output wire [TRK_DEPTH-1:0] tmo_stop_o;  // registered pulse: its last answer was counted
  output wire [TRK_DEPTH-1:0] tmo_now_o;  // level: it waits for an isolated port's forward
  output wire [TRK_DEPTH*SRC_W-1:0] ent_port_o;  // registered: lowest port still to answer
  // Answer that matches nothing expected, a late one, or SNP_ACK (registered record,
  // FLT_CCP_ILLEGAL): lowest such port and the entry its answer named
  output wire flt_illegal_o;
  output wire [CCP_PORT_W-1:0] flt_illegal_port_o;
  output wire [TRK_W-1:0] flt_illegal_trk_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_snp: N_CCP must be 1 to 16");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_snp: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_snp: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Issue: the snoops of the action, one per target port
  // -------------------------------------------------------------------------
  // A forwarded port gets only its forward: the rule table never sends an Inv to the owner
  // it forwards to (the bound checker asserts it), and a port takes one snoop per cycle.
  // An isolated port gets nothing: the collection counts its Inv as answered and times its
  // forward out at once.
  wire                     snp_fwd_valid;
  wire [CCP_SNP_OPC_W-1:0] snp_fwd_opc;
  wire [        N_CCP-1:0] snp_fwd_oh;  // port that receives the forward
  wire [        N_CCP-1:0] snp_inv;  // ports the action invalidates, isolated ones included
  wire [        N_CCP-1:0] snp_target;  // ports the action snoops, isolated ones included
  wire [        N_CCP-1:0] snp_push;  // ports written in this cycle
  wire [        N_CCP-1:0] snp_push_ready;  // the port's queue can take a snoop
  wire [        N_CCP-1:0] snp_lost;  // target whose queue is full: the snoop is not queued
  wire [        N_CCP-1:0] snp_q_empty;  // the port's queue holds nothing
  wire                     snp_act_snoops;
  wire                     snp_rly;

  assign snp_fwd_valid = act_valid_i & ((act_fwd_i == SNPK_FWD_GETS) |
                                        (act_fwd_i == SNPK_FWD_GETM));
  assign snp_fwd_opc = (act_fwd_i == SNPK_FWD_GETM) ? SNP_FWD_GETM : SNP_FWD_GETS;

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      localparam [CCP_PORT_W-1:0] PORT_IDX = port;
      wire [CCP_SNP_OPC_W-1:0] push_opc;

      assign snp_fwd_oh[port] = snp_fwd_valid & (act_fwd_port_i == PORT_IDX);
      assign snp_inv[port]    = act_valid_i & act_inv_mask_i[port] & ~snp_fwd_oh[port];
      assign snp_target[port] = snp_fwd_oh[port] | snp_inv[port];
      assign snp_push[port]   = snp_target[port] & ~iso_i[port] & snp_push_ready[port];
      assign snp_lost[port]   = snp_target[port] & ~iso_i[port] & ~snp_push_ready[port];
      assign push_opc         = snp_fwd_oh[port] ? snp_fwd_opc : SNP_INV;

      ehn_snp_q #(
        .TRK_DEPTH(TRK_DEPTH),
        .PA_W     (PA_W)
      ) u_q (
        .clk          (clk),
        .rst_n        (rst_n),
        .push_i       (snp_push[port]),
        .push_ready_o (snp_push_ready[port]),
        .push_opcode_i(push_opc),
        .push_trk_i   (act_trk_i),
        .push_line_i  (act_line_i),
        .snp_valid_o  (ccp_snp_valid_o[port]),
        .snp_ready_i  (ccp_snp_ready_i[port]),
        .snp_opcode_o (ccp_snp_opcode_o[port*CCP_SNP_OPC_W+:CCP_SNP_OPC_W]),
        .snp_hid_o    (ccp_snp_hid_o[port*CCP_HID_W+:CCP_HID_W]),
        .snp_addr_o   (ccp_snp_addr_o[port*PA_W+:PA_W]),
        .snp_par_o    (ccp_snp_par_o[port]),
        .empty_o      (snp_q_empty[port])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Collection
  // -------------------------------------------------------------------------
  // Inv-Acks are relayed when the requester, a coherent port, receives DATA or GRANT from the
  // home with a non-zero ack count and counts them itself; otherwise (COMP, ATOMIC's DATA with
  // count 0, an I/O requester) the home only collects.
  assign snp_act_snoops = |snp_target;
  assign snp_rly = ((act_rsp_i == RSPK_DATA) | (act_rsp_i == RSPK_GRANT)) &
                   (act_ack_cnt_i != {CCP_ACK_W{1'b0}}) &
                   ~act_src_i[SRC_IO_B] & ({1'b0, act_src_i[CCP_PORT_W-1:0]} < N_CCP_PORTS);

  wire [       TRK_DEPTH-1:0] snp_rly_req;
  wire [TRK_DEPTH*INFO_W-1:0] snp_rly_info;
  wire [       TRK_DEPTH-1:0] snp_rly_take;
  wire [       TRK_DEPTH-1:0] snp_rly_busy;

  ehn_snp_col #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_col (
    .clk               (clk),
    .rst_n             (rst_n),
    .ld_valid_i        (snp_act_snoops),
    .ld_trk_i          (act_trk_i),
    .ld_inv_i          (snp_inv),
    .ld_fwd_i          (snp_fwd_valid),
    .ld_fwd_port_i     (act_fwd_port_i),
    .ld_lost_i         (snp_lost),
    .ld_push_i         (snp_push),
    .ld_rly_i          (snp_rly),
    .ld_rly_info_i     ({act_src_i[CCP_PORT_W-1:0], act_txnid_i}),
    .snp_rsp_valid_i   (snp_rsp_valid_i),
    .snp_rsp_opcode_i  (snp_rsp_opcode_i),
    .snp_rsp_trk_i     (snp_rsp_trk_i),
    .fwd_done_valid_i  (fwd_done_valid_i),
    .fwd_done_trk_i    (fwd_done_trk_i),
    .ans_port_i        (ans_port_i),
    .ans_trk_i         (ans_trk_i),
    .q_empty_i         (snp_q_empty),
    .ans_ok_o          (ans_ok_o),
    .iso_i             (iso_i),
    .tmo_err_valid_i   (tmo_err_valid_i),
    .tmo_err_kind_i    (tmo_err_kind_i),
    .tmo_err_trk_i     (tmo_err_trk_i),
    .rly_req_o         (snp_rly_req),
    .rly_info_o        (snp_rly_info),
    .rly_take_i        (snp_rly_take),
    .rly_busy_i        (snp_rly_busy),
    .done_o            (done_o),
    .busy_o            (busy_o),
    .tmo_start_o       (tmo_start_o),
    .tmo_stop_o        (tmo_stop_o),
    .tmo_now_o         (tmo_now_o),
    .ent_port_o        (ent_port_o),
    .flt_illegal_o     (flt_illegal_o),
    .flt_illegal_port_o(flt_illegal_port_o),
    .flt_illegal_trk_o (flt_illegal_trk_o)
  );

  // -------------------------------------------------------------------------
  // Relays
  // -------------------------------------------------------------------------
  // Relay credits keep a requester that stops taking RSP from holding up the relays of the
  // others. A relay is dropped once its request has been answered RSPH_ERR, whatever the
  // cause (rly_kill_i); an isolated requester's other relays are sent as its other responses
  // are, and dropped where they are (its port stopped taking RSP).
  ehn_snp_rly #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_rly (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_i      (snp_rly_req),
    .info_i     (snp_rly_info),
    .take_o     (snp_rly_take),
    .busy_o     (snp_rly_busy),
    .iso_i      (iso_i),
    .stop_i     (rly_stop_i),
    .kill_i     (rly_kill_i),
    .crd_ret_i  (rly_crd_ret_i),
    .crd_ok_o   (rly_crd_ok_o),
    .rly_valid_o(rly_valid_o),
    .rly_ready_i(rly_ready_i),
    .rly_port_o (rly_port_o),
    .rly_txnid_o(rly_txnid_o),
    .rly_hid_o  (rly_hid_o)
  );

endmodule
