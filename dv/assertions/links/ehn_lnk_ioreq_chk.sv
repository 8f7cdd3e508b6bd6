// ehn_lnk_ioreq_chk: the I/O bridge's line requests into the ingress (GetV, PutV; doc/units/
// iobridge.rst): valid held until ready, payload stable while stalled, valid known out of
// reset (ehn_hs_chk). Bound in ehn_top by ehn_top_link_bind.sv.
// Latency: none (checker only). Handshakes: observes iob_req_valid / ready.

module ehn_lnk_ioreq_chk #(
  parameter SRC_W = 5,
  parameter OPC_W = 4,
  parameter TXN_W = 6,
  parameter PA_W  = 40
) (
  input wire             clk,
  input wire             rst_n,
  // I/O line request
  input wire             valid_i,
  input wire             ready_i,
  input wire [SRC_W-1:0] src_i,
  input wire [OPC_W-1:0] opcode_i,
  input wire [TXN_W-1:0] txnid_i,
  input wire [ PA_W-1:0] addr_i
);

  ehn_hs_chk #(
    .WIDTH(SRC_W + OPC_W + TXN_W + PA_W)
  ) u_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i),
    .data_i ({src_i, opcode_i, txnid_i, addr_i})
  );

endmodule
