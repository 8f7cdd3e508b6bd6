// ehn_lnk_rsp_chk: the tracker's response link (doc/architecture.rst, Tracker to response
// output): valid held until ready, payload stable while stalled, valid known out of reset
// (ehn_hs_chk), and ready high whenever valid is (the page: the tracker selects a response
// only for a port with credits, and a response to an I/O requester goes to the bridge, which
// is always ready). Bound in ehn_top by ehn_top_link_bind.sv.
// Latency: none (checker only). Handshakes: observes rsp_valid / rsp_ready.

module ehn_lnk_rsp_chk #(
  parameter PORT_W  = 4,
  parameter OPC_W   = 3,
  parameter TXN_W   = 6,
  parameter HID_W   = 7,
  parameter GRANT_W = 3,
  parameter ACK_W   = 5
) (
  input wire               clk,
  input wire               rst_n,
  // Tracker response
  input wire               valid_i,
  input wire               ready_i,
  input wire [ PORT_W-1:0] port_i,
  input wire [  OPC_W-1:0] opcode_i,
  input wire [  TXN_W-1:0] txnid_i,
  input wire [  HID_W-1:0] hid_i,
  input wire [GRANT_W-1:0] grant_i,
  input wire [  ACK_W-1:0] ack_cnt_i,
  input wire               io_i
);

  ehn_hs_chk #(
    .WIDTH(PORT_W + OPC_W + TXN_W + HID_W + GRANT_W + ACK_W + 1)
  ) u_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i),
    .data_i ({port_i, opcode_i, txnid_i, hid_i, grant_i, ack_cnt_i, io_i})
  );

  ehn_lnk_ready_chk u_ready (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i)
  );

endmodule
