// Formal model of ehn_sync with metastability, from Common cells, ehn_sync and ehn_rst_sync
// (read by Yosys's own reader with -formal, for the global clock; read_slang takes the cell's
// ports from rtl/common/ehn_sync.v and leaves its instances as black boxes that this module,
// of the same name, parameters and ports, fills). At an edge of clk each bit of the first
// stage resolves, chosen freely by the solver and each bit on its own, to the level d_i has
// just before the edge (the new level), to the level d_i had at the previous edge of clk (a
// change since then resolved late: q_o follows after three edges instead of two), or to the
// level d_i had one solver step before the edge (a change in the setup window, also the last
// change of a level that changed twice since the previous edge, resolves to the level before
// it). A bit that did not change takes its level in every case. The second stage copies the
// first. Reset loads RESET_VAL into both stages, as in the cell. Latency: two to three clk
// edges. Handshakes: none.

module ehn_sync #(
  parameter             WIDTH     = 1,
  parameter [WIDTH-1:0] RESET_VAL = {WIDTH{1'b0}}
) (
  // Destination clock and reset
  input  wire             clk,
  input  wire             rst_n,
  // Asynchronous input and synchronized output
  input  wire [WIDTH-1:0] d_i,
  output wire [WIDTH-1:0] q_o
);

  (* anyseq *)reg  [WIDTH-1:0] sync_pick_old;  // per bit: resolve to an old level
  (* anyseq *)reg  [WIDTH-1:0] sync_pick_step;  // per bit: that old level is the last step's
  reg  [WIDTH-1:0] sync_last_q;  // d_i at the previous edge of clk
  reg  [WIDTH-1:0] sync_step_q;  // d_i one solver step before
  reg  [WIDTH-1:0] sync_meta_q;
  reg  [WIDTH-1:0] sync_out_q;
  wire [WIDTH-1:0] sync_old;
  wire [WIDTH-1:0] sync_meta_d;

  assign sync_old    = (sync_step_q & sync_pick_step) | (sync_last_q & ~sync_pick_step);
  assign sync_meta_d = (sync_old & sync_pick_old) | (d_i & ~sync_pick_old);

  always @($global_clock) begin
    sync_step_q <= d_i;
  end

  // Follows d_i at every edge, in reset too (the input flop keeps sampling).
  always @(posedge clk) begin
    sync_last_q <= d_i;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VAL;
      sync_out_q  <= RESET_VAL;
    end else begin
      sync_meta_q <= sync_meta_d;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign q_o = sync_out_q;

endmodule
