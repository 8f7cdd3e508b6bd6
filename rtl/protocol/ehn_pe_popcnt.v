// ehn_pe_popcnt: number of set bits of a vector, as a balanced adder tree.
// The vector is padded with zeros to a power of two P; level l adds pairs of the level l-1
// sums (l bits each) into l+1 bits, so the depth is clog2(P) small adders (for 16 inputs:
// half adders, then 2-, 3- and 4-bit adds), not a chain over the inputs.
// Latency: combinational. Handshakes: none.

module ehn_pe_popcnt #(
  parameter N     = 16,  // input bits, 1 to 256
  parameter OUT_W = 5    // count width, at least clog2(P)+1
) (
  input  wire [N-1:0]     vec_i,  // bits to count
  output wire [OUT_W-1:0] cnt_o   // number of ones in vec_i
);

  localparam LVL   = (N > 1) ? $clog2(N) : 0;  // tree levels
  localparam P     = 1 << LVL;                  // padded width
  localparam SUM_W = LVL + 1;                   // width of the final sum

  generate
    if (N < 1 || N > 256) begin : g_bad_n
      $error("ehn_pe_popcnt: N must be 1 to 256");
    end
    if (OUT_W < SUM_W) begin : g_bad_out_w
      $error("ehn_pe_popcnt: OUT_W must be at least clog2(N)+1");
    end
  endgenerate

  genvar lvl;
  genvar node;
  generate
    for (lvl = 0; lvl <= LVL; lvl = lvl + 1) begin : g_lvl
      // (P >> lvl) sums of lvl+1 bits each
      wire [(P >> lvl)*(lvl+1)-1:0] sum;
      if (lvl == 0) begin : g_leaf
        if (P > N) begin : g_pad
          assign sum = {{(P-N){1'b0}}, vec_i};
        end else begin : g_nopad
          assign sum = vec_i;
        end
      end else begin : g_add
        for (node = 0; node < (P >> lvl); node = node + 1) begin : g_node
          assign sum[node*(lvl+1) +: (lvl+1)] =
            {1'b0, g_lvl[lvl-1].sum[(2*node)*lvl +: lvl]} +
            {1'b0, g_lvl[lvl-1].sum[(2*node+1)*lvl +: lvl]};
        end
      end
    end
  endgenerate

  generate
    if (OUT_W > SUM_W) begin : g_ext
      assign cnt_o = {{(OUT_W-SUM_W){1'b0}}, g_lvl[LVL].sum};
    end else begin : g_noext
      assign cnt_o = g_lvl[LVL].sum;
    end
  endgenerate

endmodule
