// ehn_lnk_req_chk: the admitted-request link, ingress to tracker (doc/architecture.rst,
// Ingress to tracker): valid held until ready, payload stable while stalled, valid known out
// of reset (ehn_hs_chk on the whole payload). Bound in ehn_top by ehn_top_link_bind.sv.
// Latency: none (checker only). Handshakes: observes req_valid / req_ready.

module ehn_lnk_req_chk #(
  parameter SRC_W   = 5,
  parameter CLASS_W = 2,
  parameter OPC_W   = 4,
  parameter TXN_W   = 6,
  parameter PA_W    = 40,
  parameter AOP_W   = 4,
  parameter ASIZE_W = 1,
  parameter SLOT_W  = 1
) (
  input wire               clk,
  input wire               rst_n,
  // Admitted request
  input wire               valid_i,
  input wire               ready_i,
  input wire [  SRC_W-1:0] src_i,
  input wire [CLASS_W-1:0] class_i,
  input wire [  OPC_W-1:0] opcode_i,
  input wire [  TXN_W-1:0] txnid_i,
  input wire [   PA_W-1:0] addr_i,
  input wire [  AOP_W-1:0] aop_i,
  input wire [ASIZE_W-1:0] asize_i,
  input wire [ SLOT_W-1:0] wslot_i
);

  localparam W = SRC_W + CLASS_W + OPC_W + TXN_W + PA_W + AOP_W + ASIZE_W + SLOT_W;

  ehn_hs_chk #(
    .WIDTH(W)
  ) u_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i),
    .data_i ({src_i, class_i, opcode_i, txnid_i, addr_i, aop_i, asize_i, wslot_i})
  );

endmodule
