// ehn_lnk_mw_chk: the memory write request link, tracker to memory interface (doc/
// architecture.rst, Tracker to memory interface): valid held until ready, payload stable
// while stalled, valid known out of reset (ehn_hs_chk). Bound in ehn_top by
// ehn_top_link_bind.sv.
// Latency: none (checker only). Handshakes: observes mw_valid / mw_ready.

module ehn_lnk_mw_chk #(
  parameter TRK_W  = 4,
  parameter LINE_W = 34,
  parameter PORT_W = 4,
  parameter SLOT_W = 1,
  parameter TXN_W  = 6
) (
  input wire              clk,
  input wire              rst_n,
  // Memory write request
  input wire              valid_i,
  input wire              ready_i,
  input wire [ TRK_W-1:0] trk_i,
  input wire [LINE_W-1:0] line_i,
  input wire [PORT_W-1:0] port_i,
  input wire [SLOT_W-1:0] slot_i,
  input wire              poison_i,
  input wire              io_i,
  input wire [ TXN_W-1:0] txnid_i
);

  ehn_hs_chk #(
    .WIDTH(TRK_W + LINE_W + PORT_W + SLOT_W + 2 + TXN_W)
  ) u_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i),
    .data_i ({trk_i, line_i, port_i, slot_i, poison_i, io_i, txnid_i})
  );

endmodule
