// ehn_lnk_lwb_chk: a whole-line write into the memory interface's write-back buffer: direct
// transfer's forwarded-line write (swb_*) and the atomic unit's result write-back (wb_*, the
// form of swb_*; doc/architecture.rst, Direct transfer of forwarded data, and the atomic
// unit's links): valid held until ready, payload stable while stalled, valid known out of
// reset (ehn_hs_chk). Bound in ehn_top by ehn_top_link_bind.sv, once per link.
// Latency: none (checker only). Handshakes: observes valid / ready.

module ehn_lnk_lwb_chk #(
  parameter TRK_W  = 4,
  parameter LINE_W = 34,
  parameter DATA_W = 512
) (
  input wire              clk,
  input wire              rst_n,
  // Line write
  input wire              valid_i,
  input wire              ready_i,
  input wire [ TRK_W-1:0] trk_i,
  input wire [LINE_W-1:0] line_i,
  input wire [DATA_W-1:0] data_i,
  input wire              poison_i
);

  ehn_hs_chk #(
    .WIDTH(TRK_W + LINE_W + DATA_W + 1)
  ) u_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i),
    .data_i ({trk_i, line_i, poison_i, data_i})
  );

endmodule
