// ehn_ccp_rsp_out: home-to-client RSP output of every coherent port.
// One response per cycle enters (rsp_*) and is written into the four-entry queue of port
// rsp_port_i; each queue drives its port's ccp_hrsp link, with the even parity bit over
// {opcode, txnid, hid, grant, ack_cnt} generated at the queue output. Ports drain
// independently, each in the order its responses entered.
// rsp_ready_o is "the queue of port rsp_port_i is not full" (a registered flag per port,
// selected by rsp_port_i). A response to a port index >= N_CCP is taken and dropped.
// Latency: a response taken in cycle t is on ccp_hrsp_valid_o in cycle t+1.
// Handshakes: rsp and ccp_hrsp are valid/ready.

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

  wire [HRSP_W-1:0] rspo_in_data;
  wire [ N_CCP-1:0] rspo_port_sel;
  wire [ N_CCP-1:0] rspo_q_in_ready;
  wire              rspo_port_ok;

  assign rspo_in_data = {rsp_opcode_i, rsp_txnid_i, rsp_hid_i, rsp_grant_i, rsp_ack_cnt_i};

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      wire [   HRSP_W-1:0] q_out;
      wire [RSP_CNT_W-1:0] q_count;
      wire                 unused_count;

      assign rspo_port_sel[port] = rsp_port_i == port;

      ehn_fifo #(
        .WIDTH(HRSP_W),
        .DEPTH(RSP_Q_DEPTH)
      ) u_rsp_q (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid_i (rsp_valid_i && rspo_port_sel[port]),
        .in_ready_o (rspo_q_in_ready[port]),
        .in_data_i  (rspo_in_data),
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

  // Ready of the addressed queue: AND-OR over the decoded port (one-hot or zero).
  assign rspo_port_ok = |rspo_port_sel;
  assign rsp_ready_o  = |(rspo_port_sel & rspo_q_in_ready) || !rspo_port_ok;

endmodule
