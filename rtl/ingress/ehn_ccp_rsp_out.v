// ehn_ccp_rsp_out: home-to-client RSP output of every coherent port.
// Two inputs share the four-entry queue of each port: the tracker's responses (rsp_*) and the
// snoop unit's relayed Inv-Acks (rly_*, sent as RSPH_INV_ACK with the relay's txnid and hid,
// grant 0, ack count 0). Each queue drives its port's ccp_hrsp link, with the even parity bit
// over {opcode, txnid, hid, grant, ack_cnt} generated at the queue output. Ports drain
// independently, each in the order its responses entered.
// Inputs for different ports are both taken in the same cycle when both queues have room.
// Inputs for the same port are taken one per cycle, alternately: one round-robin bit for the
// whole unit says which input wins the next such collision and flips when the winner is taken
// (each input holds one port at a time, so this alternates at every port).
// Each ready is "the queue of its port is not full" (a registered flag per port, selected by
// its own port field), ANDed with "not losing a collision" (the other input's valid and port
// and the round-robin bit); it depends on no other payload field and not on its own input's
// valid. A response or relay to a port index >= N_CCP is taken and dropped.
// Latency: a response or relay taken in cycle t is on ccp_hrsp_valid_o in cycle t+1.
// Handshakes: rsp, rly and ccp_hrsp are valid/ready.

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
  rly_valid_i,
  rly_ready_o,
  rly_port_i,
  rly_txnid_i,
  rly_hid_i,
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

  localparam RSP_Q_DEPTH = 4;
  localparam RSP_CNT_W = $clog2(RSP_Q_DEPTH + 1);
  // Queue entry, also the fields covered by the parity bit
  localparam HRSP_W = CCP_RSP_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Responses from the tracker
  input wire rsp_valid_i;
  output wire rsp_ready_o;
  input wire [CCP_PORT_W-1:0] rsp_port_i;
  input wire [CCP_RSP_OPC_W-1:0] rsp_opcode_i;
  input wire [CCP_TXN_W-1:0] rsp_txnid_i;
  input wire [CCP_HID_W-1:0] rsp_hid_i;
  input wire [CCP_GRANT_W-1:0] rsp_grant_i;
  input wire [CCP_ACK_W-1:0] rsp_ack_cnt_i;
  // Relayed Inv-Acks from snoop collection
  input wire rly_valid_i;
  output wire rly_ready_o;
  input wire [CCP_PORT_W-1:0] rly_port_i;
  input wire [CCP_TXN_W-1:0] rly_txnid_i;
  input wire [CCP_HID_W-1:0] rly_hid_i;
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
  wire [ N_CCP-1:0] rspo_q_in_ready;  // per port: queue not full (registered)

  assign rspo_rsp_data = {rsp_opcode_i, rsp_txnid_i, rsp_hid_i, rsp_grant_i, rsp_ack_cnt_i};
  assign rspo_rly_data = {
    RSPH_INV_ACK, rly_txnid_i, rly_hid_i, {CCP_GRANT_W{1'b0}}, {CCP_ACK_W{1'b0}}
  };

  // -------------------------------------------------------------------------
  // Collision of the two inputs on one port, round robin between them
  // -------------------------------------------------------------------------
  // A collision is both inputs valid for the same port index (including an index >= N_CCP,
  // where both are dropped one after the other). The loser's ready is low for that cycle.
  reg  rspo_rly_first_q;  // the relay wins the next collision
  reg  rspo_rly_first_d;
  wire rspo_same_port;
  wire rspo_collide;
  wire rspo_rsp_lose;
  wire rspo_rly_lose;
  wire rspo_rsp_room;
  wire rspo_rly_room;

  assign rspo_same_port = rsp_port_i == rly_port_i;
  assign rspo_collide   = rsp_valid_i & rly_valid_i & rspo_same_port;
  assign rspo_rsp_lose  = rly_valid_i & rspo_same_port & rspo_rly_first_q;
  assign rspo_rly_lose  = rsp_valid_i & rspo_same_port & ~rspo_rly_first_q;

  // Priority moves to the loser when the winner is taken (both address the same queue, so
  // the winner is taken when that queue has room).
  always @* begin
    rspo_rly_first_d = rspo_rly_first_q;
    if (rspo_collide & rspo_rsp_room) begin
      rspo_rly_first_d = ~rspo_rly_first_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rspo_rly_first_q <= 1'b0;
    end else begin
      rspo_rly_first_q <= rspo_rly_first_d;
    end
  end

  // -------------------------------------------------------------------------
  // Per-port queues
  // -------------------------------------------------------------------------
  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      wire [   HRSP_W-1:0] q_out;
      wire [RSP_CNT_W-1:0] q_count;
      wire                 unused_count;
      wire                 q_wr_rsp;
      wire                 q_wr_rly;
      wire                 q_wr;

      assign rspo_rsp_sel[port] = rsp_port_i == port;
      assign rspo_rly_sel[port] = rly_port_i == port;

      // At most one of the two writes per port: both selected means a collision, and exactly
      // one input loses it. The write is offered to the queue only while it has room: the
      // input offered to a full queue could change (the other input arriving and winning),
      // so the queue's own input channel never stalls; the stall is at rsp_* / rly_*.
      assign q_wr_rsp           = rsp_valid_i & ~rspo_rsp_lose & rspo_rsp_sel[port];
      assign q_wr_rly           = rly_valid_i & ~rspo_rly_lose & rspo_rly_sel[port];
      assign q_wr               = (q_wr_rsp | q_wr_rly) & rspo_q_in_ready[port];

      ehn_fifo #(
        .WIDTH(HRSP_W),
        .DEPTH(RSP_Q_DEPTH)
      ) u_rsp_q (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid_i (q_wr),
        .in_ready_o (rspo_q_in_ready[port]),
        .in_data_i  (q_wr_rly ? rspo_rly_data : rspo_rsp_data),
        .out_valid_o(ccp_hrsp_valid_o[port]),
        .out_ready_i(ccp_hrsp_ready_i[port]),
        .out_data_o (q_out),
        .count_o    (q_count)
      );

      assign unused_count = ^q_count;

      ehn_parity #(
        .WIDTH(HRSP_W)
      ) u_par (
        .data_i(q_out),
        .par_o (ccp_hrsp_par_o[port])
      );

      assign {ccp_hrsp_opcode_o[port*CCP_RSP_OPC_W +: CCP_RSP_OPC_W],
              ccp_hrsp_txnid_o[port*CCP_TXN_W +: CCP_TXN_W],
              ccp_hrsp_hid_o[port*CCP_HID_W +: CCP_HID_W],
              ccp_hrsp_grant_o[port*CCP_GRANT_W +: CCP_GRANT_W],
              ccp_hrsp_ack_cnt_o[port*CCP_ACK_W +: CCP_ACK_W]} = q_out;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Readies
  // -------------------------------------------------------------------------
  // Room in the addressed queue: AND-OR over the decoded port (one-hot or zero); an index
  // >= N_CCP always has room (dropped).
  assign rspo_rsp_room = |(rspo_rsp_sel & rspo_q_in_ready) | ~|rspo_rsp_sel;
  assign rspo_rly_room = |(rspo_rly_sel & rspo_q_in_ready) | ~|rspo_rly_sel;
  assign rsp_ready_o   = rspo_rsp_room & ~rspo_rsp_lose;
  assign rly_ready_o   = rspo_rly_room & ~rspo_rly_lose;

endmodule
