// ehn_sf_plru_touch: tree pseudo-LRU update for an access to one way.
// Every node on the path from the root to way_i is set to point away from way_i (node bit 1
// when way_i is in its lower half, 0 when in its upper half); other nodes keep their bits.
// Tree layout as in ehn_sf_plru_victim. The path is fixed by way_i alone, so each node bit is
// a decode of way_i and one multiplexer: about 4 gate levels for 16 ways.
// Latency: combinational. Handshakes: none.

module ehn_sf_plru_touch #(
  parameter WAYS = 16  // ways of the set, power of 2, 2 to 16
) (
  input  wire [        WAYS-2:0] plru_i,  // tree node bits before the access
  input  wire [$clog2(WAYS)-1:0] way_i,   // way accessed
  output reg  [        WAYS-2:0] plru_o   // tree node bits after the access
);

  localparam WAY_W = $clog2(WAYS);

  generate
    if (WAYS < 2 || (1 << WAY_W) != WAYS) begin : g_bad_ways
      $error("ehn_sf_plru_touch: WAYS must be a power of 2, at least 2");
    end
  endgenerate

  integer lvl;
  integer node;

  always @* begin
    plru_o = plru_i;
    node   = 0;
    for (lvl = 0; lvl < WAY_W; lvl = lvl + 1) begin
      plru_o[node] = ~way_i[WAY_W-1-lvl];
      node         = 2 * node + 1 + {31'd0, way_i[WAY_W-1-lvl]};
    end
  end

endmodule
