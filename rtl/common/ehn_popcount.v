// ehn_popcount: number of set bits of a vector, by a binary tree of adders.
// Level 0 holds the bits (padded with zeros to a power of 2); each level adds pairs of the level
// below, one bit wider, so the depth is log2(N) small adders (N = 16: four levels of 1- to
// 4-bit adds). Meant for short vectors (per-port event vectors, N up to 16).
// Latency: combinational. Handshakes: none.

module ehn_popcount #(
  parameter N = 8,
  parameter W = $clog2(N + 1)  // width of the count
) (
  input  wire [N-1:0] vec_i,
  output wire [W-1:0] cnt_o
);

  localparam L = $clog2(N);  // tree levels
  localparam NP = 1 << L;  // padded width

  generate
    if (N < 1 || W < $clog2(N + 1)) begin : g_bad_param
      $error("ehn_popcount: N must be at least 1 and W at least clog2(N + 1)");
    end
  endgenerate

  // Every level's partial counts in one vector: level lvl holds NP >> lvl counts of lvl + 1
  // bits each, from bit lvl_off(lvl) on.
  function integer lvl_off;
    input integer lvl;
    integer k;
    begin
      lvl_off = 0;
      for (k = 0; k < lvl; k = k + 1) begin
        lvl_off = lvl_off + (NP >> k) * (k + 1);
      end
    end
  endfunction

  localparam TREE_W = lvl_off(L + 1);

  // Split per bit for simulation speed (one vector feeds itself level by level); a 1-bit tree
  // (N = 1) has nothing to split.
  /* verilator lint_off SPLITVAR */
  wire [TREE_W-1:0] pc_tree  /* verilator split_var */;
  /* verilator lint_on SPLITVAR */

  genvar lvl;
  genvar node;
  generate
    if (NP > N) begin : g_pad
      assign pc_tree[NP-1:0] = {{(NP - N) {1'b0}}, vec_i};
    end else begin : g_nopad
      assign pc_tree[NP-1:0] = vec_i;
    end
    for (lvl = 1; lvl <= L; lvl = lvl + 1) begin : g_lvl
      localparam OFF = lvl_off(lvl);
      localparam OFF_IN = lvl_off(lvl - 1);
      for (node = 0; node < (NP >> lvl); node = node + 1) begin : g_node
        assign pc_tree[OFF+node*(lvl+1)+:(lvl+1)] =
            {1'b0, pc_tree[OFF_IN+(2*node)*lvl+:lvl]} + {1'b0, pc_tree[OFF_IN+(2*node+1)*lvl+:lvl]};
      end
    end
  endgenerate

  // The root: one count of L + 1 bits
  localparam ROOT = lvl_off(L);

  generate
    if (W > L + 1) begin : g_wide
      assign cnt_o = {{(W - L - 1) {1'b0}}, pc_tree[ROOT+:L+1]};
    end else begin : g_fit
      assign cnt_o = pc_tree[ROOT+:W];
    end
  endgenerate

endmodule
