// ehn_lnk_rly_chk: the relayed INV_ACK link, snoop unit to the RSP output (doc/
// architecture.rst, Snoop issue and collection): valid held until ready, payload stable
// while stalled, valid known out of reset (ehn_hs_chk), at the receiving end in ehn_top (the
// snoop unit's bind checks the same link at its source register). Bound by
// ehn_top_link_bind.sv.
// Latency: none (checker only). Handshakes: observes rly_valid / rly_ready.

module ehn_lnk_rly_chk #(
  parameter PORT_W = 4,
  parameter TXN_W  = 6,
  parameter HID_W  = 7
) (
  input wire              clk,
  input wire              rst_n,
  // Relayed INV_ACK
  input wire              valid_i,
  input wire              ready_i,
  input wire [PORT_W-1:0] port_i,
  input wire [ TXN_W-1:0] txnid_i,
  input wire [ HID_W-1:0] hid_i
);

  ehn_hs_chk #(
    .WIDTH(PORT_W + TXN_W + HID_W)
  ) u_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i),
    .data_i ({port_i, txnid_i, hid_i})
  );

endmodule
