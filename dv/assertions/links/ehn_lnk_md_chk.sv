// ehn_lnk_md_chk: the memory data streams, memory interface to direct transfer, one per
// memory port (doc/architecture.rst, Memory interface to direct transfer): per stream, valid
// held until ready, beat stable while stalled, valid known out of reset (ehn_hs_chk), and
// md_ready 1 out of reset (the page states it constant: direct transfer takes a beat in every
// cycle). Bound in ehn_top by ehn_top_link_bind.sv; stream m of each vector at [m*W +: W].
// Latency: none (checker only). Handshakes: observes md_valid[m] / md_ready[m].

module ehn_lnk_md_chk #(
  parameter N      = 1,
  parameter TRK_W  = 4,
  parameter BEAT_W = 256
) (
  input wire                clk,
  input wire                rst_n,
  // Memory data, per memory port
  input wire [       N-1:0] valid_i,
  input wire [       N-1:0] ready_i,
  input wire [ N*TRK_W-1:0] trk_i,
  input wire [       N-1:0] beat_i,
  input wire [       N-1:0] last_i,
  input wire [N*BEAT_W-1:0] data_i,
  input wire [       N-1:0] poison_i
);

  genvar m;
  generate
    for (m = 0; m < N; m = m + 1) begin : g_mem
      ehn_hs_chk #(
        .WIDTH(TRK_W + 3 + BEAT_W)
      ) u_hs (
        .clk(clk),
        .rst_n(rst_n),
        .valid_i(valid_i[m]),
        .ready_i(ready_i[m]),
        .data_i({
          trk_i[m*TRK_W+:TRK_W], beat_i[m], last_i[m], poison_i[m], data_i[m*BEAT_W+:BEAT_W]
        })
      );

      ehn_lnk_ready_chk u_ready (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid_i(1'b1),
        .ready_i(ready_i[m])
      );
    end
  endgenerate

endmodule
