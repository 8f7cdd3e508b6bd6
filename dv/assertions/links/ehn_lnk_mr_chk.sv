// ehn_lnk_mr_chk: the memory read request link, tracker to memory interface (doc/
// architecture.rst, Tracker to memory interface): valid held until ready, payload stable
// while stalled, valid known out of reset (ehn_hs_chk); mr_ready is 1 out of reset (the page
// states it constant: every port's read queue holds TRK_DEPTH reads). Bound in ehn_top by
// ehn_top_link_bind.sv.
// Latency: none (checker only). Handshakes: observes mr_valid / mr_ready.

module ehn_lnk_mr_chk #(
  parameter TRK_W  = 4,
  parameter LINE_W = 34
) (
  input wire              clk,
  input wire              rst_n,
  // Memory read request
  input wire              valid_i,
  input wire              ready_i,
  input wire [ TRK_W-1:0] trk_i,
  input wire [LINE_W-1:0] line_i
);

  ehn_hs_chk #(
    .WIDTH(TRK_W + LINE_W)
  ) u_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i),
    .data_i ({trk_i, line_i})
  );

  ehn_lnk_ready_chk u_ready (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(1'b1),
    .ready_i(ready_i)
  );

endmodule
