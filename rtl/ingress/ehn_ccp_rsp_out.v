// ehn_ccp_rsp_out: home-to-client RSP output of every coherent port.
// Three sources, each with its own queue per port (ehn_ccp_rsp_port): the tracker's responses
// (rsp_*), the snoop unit's relayed Inv-Acks (rly_*, sent as RSPH_INV_ACK with the relay's
// txnid, hid 0, grant 0, ack count 0) and the ingress responses (irsp_*, per port: RETRY,
// CREDIT, ERR with hid 0, ack count 0 and the credit class as grant). Each port merges its
// queues round robin onto its ccp_hrsp link, so a client that stops taking RSP fills only
// its own queues; a tracker RSPH_ERR is held until the relays that were in its port's relay
// queue when it became the tracker queue's head have left. rsp_ready_o is the tracker queue
// of rsp_port_i not full (the tracker only sends a response when the port has a response
// credit, so it is then always high); rly_ready_o likewise for the relay queue of
// rly_port_i. Each ready uses only its own port field. rsp_crd_ret_o returns one response
// credit per tracker response that left port n, rly_crd_ret_o one relay credit per relayed
// Inv-Ack that left port n (to the snoop unit).
// irsp_empty_o (registered) says port n's ingress response queue is empty.
// A response or relay to a port index >= N_CCP is taken and dropped.
// Latency: a response, relay or ingress response written in cycle t is on ccp_hrsp_valid_o
// in cycle t+1 when its port's merge picks it (a tracker RSPH_ERR after those relays).
// Handshakes: rsp, rly, irsp and ccp_hrsp are valid/ready; the credit returns are events.

module ehn_ccp_rsp_out (
  clk,
  rst_n,
  rsp_valid_i,
  rsp_ready_o,
  rsp_port_i,
  rsp_opcode_i,
  rsp_txnid_i,
  rsp_hid_i,
  rsp_grant_i,
  rsp_ack_cnt_i,
  rsp_crd_ret_o,
  rly_crd_ret_o,
  rly_valid_i,
  rly_ready_o,
  rly_port_i,
  rly_txnid_i,
  rly_hid_i,
  irsp_valid_i,
  irsp_ready_o,
  irsp_room2_o,
  irsp_empty_o,
  irsp_opcode_i,
  irsp_txnid_i,
  irsp_class_i,
  ccp_hrsp_valid_o,
  ccp_hrsp_ready_i,
  ccp_hrsp_opcode_o,
  ccp_hrsp_txnid_o,
  ccp_hrsp_hid_o,
  ccp_hrsp_grant_o,
  ccp_hrsp_ack_cnt_o,
  ccp_hrsp_par_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16

  `include "ehn_defs.vh"

  // Queue entry, also the fields covered by the parity bit
  localparam HRSP_W = CCP_RSP_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Responses from the tracker, and response credits back to it
  input wire rsp_valid_i;
  output wire rsp_ready_o;
  input wire [CCP_PORT_W-1:0] rsp_port_i;
  input wire [CCP_RSP_OPC_W-1:0] rsp_opcode_i;
  input wire [CCP_TXN_W-1:0] rsp_txnid_i;
  input wire [CCP_HID_W-1:0] rsp_hid_i;
  input wire [CCP_GRANT_W-1:0] rsp_grant_i;
  input wire [CCP_ACK_W-1:0] rsp_ack_cnt_i;
  output wire [N_CCP-1:0] rsp_crd_ret_o;
  output wire [N_CCP-1:0] rly_crd_ret_o;  // a relayed Inv-Ack left port n (event)
  // Relayed Inv-Acks from snoop collection
  input wire rly_valid_i;
  output wire rly_ready_o;
  input wire [CCP_PORT_W-1:0] rly_port_i;
  input wire [CCP_TXN_W-1:0] rly_txnid_i;
  // The relay's entry: not sent (a relayed INV_ACK carries hid 0, doc/coherent_port.rst, Links)
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CCP_HID_W-1:0] rly_hid_i;
  /* verilator lint_on UNUSEDSIGNAL */
  // Ingress responses, per port
  input wire [N_CCP-1:0] irsp_valid_i;
  output wire [N_CCP-1:0] irsp_ready_o;
  output wire [N_CCP-1:0] irsp_room2_o;
  output wire [N_CCP-1:0] irsp_empty_o;  // registered: the ingress response queue is empty
  input wire [N_CCP*CCP_RSP_OPC_W-1:0] irsp_opcode_i;
  input wire [N_CCP*CCP_TXN_W-1:0] irsp_txnid_i;
  input wire [N_CCP-1:0] irsp_class_i;
  // Coherent ports: RSP, home to client
  output wire [N_CCP-1:0] ccp_hrsp_valid_o;
  input wire [N_CCP-1:0] ccp_hrsp_ready_i;
  output wire [N_CCP*CCP_RSP_OPC_W-1:0] ccp_hrsp_opcode_o;
  output wire [N_CCP*CCP_TXN_W-1:0] ccp_hrsp_txnid_o;
  output wire [N_CCP*CCP_HID_W-1:0] ccp_hrsp_hid_o;
  output wire [N_CCP*CCP_GRANT_W-1:0] ccp_hrsp_grant_o;
  output wire [N_CCP*CCP_ACK_W-1:0] ccp_hrsp_ack_cnt_o;
  output wire [N_CCP-1:0] ccp_hrsp_par_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_ccp_rsp_out: N_CCP must be 1 to 16");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Input payloads and port decode
  // -------------------------------------------------------------------------
  wire [HRSP_W-1:0] rspo_rsp_data;
  wire [HRSP_W-1:0] rspo_rly_data;
  wire [ N_CCP-1:0] rspo_rsp_sel;  // rsp_port_i decoded (one-hot or zero)
  wire [ N_CCP-1:0] rspo_rly_sel;  // rly_port_i decoded (one-hot or zero)
  wire [ N_CCP-1:0] rspo_trk_ready;  // per port: tracker queue not full (registered)
  wire [ N_CCP-1:0] rspo_rly_ready;  // per port: relay queue not full (registered)

  assign rspo_rsp_data = {rsp_opcode_i, rsp_txnid_i, rsp_hid_i, rsp_grant_i, rsp_ack_cnt_i};
  assign rspo_rly_data = {
    RSPH_INV_ACK, rly_txnid_i, {CCP_HID_W{1'b0}}, {CCP_GRANT_W{1'b0}}, {CCP_ACK_W{1'b0}}
  };

  // -------------------------------------------------------------------------
  // Per-port outputs
  // -------------------------------------------------------------------------
  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      wire [HRSP_W-1:0] irsp_data;
      wire [HRSP_W-1:0] hrsp_data;

      assign rspo_rsp_sel[port] = rsp_port_i == port;
      assign rspo_rly_sel[port] = rly_port_i == port;

      assign irsp_data = {
        irsp_opcode_i[port*CCP_RSP_OPC_W+:CCP_RSP_OPC_W],
        irsp_txnid_i[port*CCP_TXN_W+:CCP_TXN_W],
        {CCP_HID_W{1'b0}},
        {{(CCP_GRANT_W - 1) {1'b0}}, irsp_class_i[port]},
        {CCP_ACK_W{1'b0}}
      };

      // A write is offered to a queue only while it has room, so no queue input stalls.
      ehn_ccp_rsp_port u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .trk_valid_i (rsp_valid_i & rspo_rsp_sel[port] & rspo_trk_ready[port]),
        .trk_ready_o (rspo_trk_ready[port]),
        .trk_data_i  (rspo_rsp_data),
        .trk_pop_o   (rsp_crd_ret_o[port]),
        .rly_pop_o   (rly_crd_ret_o[port]),
        .rly_valid_i (rly_valid_i & rspo_rly_sel[port] & rspo_rly_ready[port]),
        .rly_ready_o (rspo_rly_ready[port]),
        .rly_data_i  (rspo_rly_data),
        .irsp_valid_i(irsp_valid_i[port]),
        .irsp_ready_o(irsp_ready_o[port]),
        .irsp_room2_o(irsp_room2_o[port]),
        .irsp_empty_o(irsp_empty_o[port]),
        .irsp_data_i (irsp_data),
        .hrsp_valid_o(ccp_hrsp_valid_o[port]),
        .hrsp_ready_i(ccp_hrsp_ready_i[port]),
        .hrsp_data_o (hrsp_data),
        .hrsp_par_o  (ccp_hrsp_par_o[port])
      );

      assign {ccp_hrsp_opcode_o[port*CCP_RSP_OPC_W +: CCP_RSP_OPC_W],
              ccp_hrsp_txnid_o[port*CCP_TXN_W +: CCP_TXN_W],
              ccp_hrsp_hid_o[port*CCP_HID_W +: CCP_HID_W],
              ccp_hrsp_grant_o[port*CCP_GRANT_W +: CCP_GRANT_W],
              ccp_hrsp_ack_cnt_o[port*CCP_ACK_W +: CCP_ACK_W]} = hrsp_data;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Readies: room in the addressed queue, AND-OR over the decoded port (one-hot or zero);
  // an index >= N_CCP always has room (dropped).
  // -------------------------------------------------------------------------
  assign rsp_ready_o = |(rspo_rsp_sel & rspo_trk_ready) | ~|rspo_rsp_sel;
  assign rly_ready_o = |(rspo_rly_sel & rspo_rly_ready) | ~|rspo_rly_sel;

endmodule
