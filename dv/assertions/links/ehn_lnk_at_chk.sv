// ehn_lnk_at_chk: the atomic unit's line links with direct transfer (doc/architecture.rst,
// Direct transfer to the atomic unit): the line input at_ln_* (entry, line, poison; port and
// txnid tied 0) and the old-line return at_rt_* (entry, requester port, txnid, line, poison):
// valid held until ready, payload stable while stalled, valid known out of reset
// (ehn_hs_chk). Bound in ehn_top by ehn_top_link_bind.sv, once per link.
// Latency: none (checker only). Handshakes: observes valid / ready.

module ehn_lnk_at_chk #(
  parameter TRK_W  = 4,
  parameter PORT_W = 4,
  parameter TXN_W  = 6,
  parameter DATA_W = 512
) (
  input wire              clk,
  input wire              rst_n,
  // Atomic line link
  input wire              valid_i,
  input wire              ready_i,
  input wire [ TRK_W-1:0] trk_i,
  input wire [PORT_W-1:0] port_i,
  input wire [ TXN_W-1:0] txnid_i,
  input wire [DATA_W-1:0] data_i,
  input wire              poison_i
);

  ehn_hs_chk #(
    .WIDTH(TRK_W + PORT_W + TXN_W + DATA_W + 1)
  ) u_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i),
    .data_i ({trk_i, port_i, txnid_i, poison_i, data_i})
  );

endmodule
