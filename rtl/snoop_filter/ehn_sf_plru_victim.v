// ehn_sf_plru_victim: victim way of a tree pseudo-LRU set.
// plru_i holds the WAYS-1 node bits of a binary tree in heap order: node n has children 2n+1
// (lower half of its ways) and 2n+2 (upper half). A node bit of 0 points at the lower half, 1 at
// the upper half; the victim is the leaf reached by following the bits from the root (node 0).
// The walk is clog2(WAYS) levels of multiplexers, each selecting a node bit with the bits
// already chosen: 6 two-input multiplexer levels for 16 ways.
// Latency: combinational. Handshakes: none.

module ehn_sf_plru_victim #(
  parameter WAYS = 16  // ways of the set, power of 2, 2 to 16
) (
  input  wire [        WAYS-2:0] plru_i,   // tree node bits, heap order
  output reg  [$clog2(WAYS)-1:0] victim_o  // way the bits point at
);

  localparam WAY_W = $clog2(WAYS);

  generate
    if (WAYS < 2 || (1 << WAY_W) != WAYS) begin : g_bad_ways
      $error("ehn_sf_plru_victim: WAYS must be a power of 2, at least 2");
    end
  endgenerate

  integer lvl;
  integer node;

  // Level lvl decides victim bit WAY_W-1-lvl (the most significant bit first).
  always @* begin
    victim_o = {WAY_W{1'b0}};
    node     = 0;
    for (lvl = 0; lvl < WAY_W; lvl = lvl + 1) begin
      victim_o[WAY_W-1-lvl] = plru_i[node];
      node                  = 2 * node + 1 + {31'd0, plru_i[node]};
    end
  end

endmodule
