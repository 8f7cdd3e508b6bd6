// ehn_trk_wake: one chain wake per cycle from the freeing chain heads.
// A chain head that frees with a successor (src_i) needs its next pointer read once, to wake
// that successor. Every cycle the lowest such head, among those freeing now and those still
// pending from earlier cycles, has its next pointer selected and decoded into wake_o (one-hot
// or zero); the others stay pending. A head that frees alone is served in its free cycle, as
// before; when k heads free together the last is served k - 1 cycles later. busy_o marks the
// heads whose next pointer may still be read, freeing now or pending, so the allocation does
// not hand those entries out again until they are served (a new successor would overwrite
// the pointer).
// Timing: the lowest-candidate select is a binary tree of 2:1 multiplexers carrying a valid
// bit and a next pointer (clog2(DEPTH) levels), then one enabled decoder (about 3 levels);
// the pending flags are cleared by a parallel-prefix lowest-set select of the same vector.
// One decoder and one tree instead of a decoder per entry and a DEPTH-input OR per target.
// Latency: a head freeing in cycle f with nothing pending wakes its successor in f (wake_o).
// Handshakes: none; src_i is a vector of single-cycle events.

module ehn_trk_wake (
  clk,
  rst_n,
  src_i,
  next_i,
  busy_o,
  wake_o
);

  parameter DEPTH = 16;  // entries, power of 2

  localparam IDX_W = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  // Chain heads freeing now that have a successor, and every entry's next pointer
  input wire [DEPTH-1:0] src_i;
  input wire [DEPTH*IDX_W-1:0] next_i;  // entry i's next pointer at [i*IDX_W +: IDX_W]
  // Heads whose next pointer is still to be read (freeing now or pending)
  output wire [DEPTH-1:0] busy_o;
  // Successor to wake now, one-hot or zero
  output wire [DEPTH-1:0] wake_o;

  reg  [DEPTH-1:0] wq_pend_q;  // freed heads whose successor is not woken yet
  wire [DEPTH-1:0] wq_cand;
  wire [DEPTH-1:0] wq_take;  // the candidate served now, one-hot or zero
  // Prefix-OR output of the lowest-set select; only the one-hot output is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEPTH-1:0] wq_above;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wq_cand = src_i | wq_pend_q;

  ehn_first_one #(
    .N(DEPTH)
  ) u_first (
    .vec_i  (wq_cand),
    .first_o(wq_take),
    .above_o(wq_above)
  );

  // Selection tree: level 0 holds the candidates and their next pointers, level l + 1 node k
  // the lower valid one of level l nodes 2k and 2k + 1, so the root (level IDX_W) carries the
  // next pointer of the lowest candidate, the entry the lowest-set select serves.
  genvar lvl_g;
  genvar nd_g;
  generate
    for (lvl_g = 0; lvl_g <= IDX_W; lvl_g = lvl_g + 1) begin : g_lvl
      localparam NODES = DEPTH >> lvl_g;
      wire [      NODES-1:0] nd_v;  // a candidate below this node
      wire [NODES*IDX_W-1:0] nd_next;  // the lowest one's next pointer
      if (lvl_g == 0) begin : g_leaf
        assign nd_v    = wq_cand;
        assign nd_next = next_i;
      end else begin : g_merge
        for (nd_g = 0; nd_g < NODES; nd_g = nd_g + 1) begin : g_nd
          assign nd_v[nd_g] = g_lvl[lvl_g-1].nd_v[2*nd_g] | g_lvl[lvl_g-1].nd_v[2*nd_g+1];
          assign nd_next[nd_g*IDX_W+:IDX_W] = g_lvl[lvl_g-1].nd_v[2*nd_g] ?
              g_lvl[lvl_g-1].nd_next[2*nd_g*IDX_W+:IDX_W] :
              g_lvl[lvl_g-1].nd_next[(2*nd_g+1)*IDX_W+:IDX_W];
        end
      end
    end
  endgenerate

  ehn_trk_dec #(
    .DEPTH(DEPTH)
  ) u_wake_dec (
    .en_i (g_lvl[IDX_W].nd_v[0]),
    .idx_i(g_lvl[IDX_W].nd_next),
    .oh_o (wake_o)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_pend_q <= {DEPTH{1'b0}};
    end else begin
      wq_pend_q <= wq_cand & ~wq_take;
    end
  end

  assign busy_o = wq_cand;

endmodule
