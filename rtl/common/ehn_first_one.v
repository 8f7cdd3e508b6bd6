// ehn_first_one: lowest set bit of a vector, as a one-hot vector, built as a log-depth tree.
// first_o[i] is set when vec_i[i] is the lowest set bit; above_o[i] is set when some bit below
// i is set (so above_o marks every position above the lowest set bit).
// above_o is a parallel-prefix OR (Kogge-Stone shape): clog2(N) levels of two-input OR gates,
// then one AND level for first_o. No carry chain, so N up to 128 stays well inside one cycle.
// Latency: combinational. Handshakes: none.

module ehn_first_one #(
  parameter N = 8
) (
  input  wire [N-1:0] vec_i,    // candidate bits
  output wire [N-1:0] first_o,  // one-hot lowest set bit of vec_i, zero when vec_i is zero
  output wire [N-1:0] above_o   // bit i: some bit of vec_i below i is set
);

  localparam LEVELS = (N > 1) ? $clog2(N) : 1;

  generate
    if (N < 1) begin : g_bad_n
      $error("ehn_first_one: N must be at least 1");
    end
  endgenerate

  // Inclusive prefix OR: level l combines each bit with the bit 2^l below it.
  reg     [N-1:0] pfx_or[0:LEVELS];
  integer         lvl;
  integer         bit_i;

  always @* begin
    pfx_or[0] = vec_i;
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin
      pfx_or[lvl+1] = pfx_or[lvl];
      for (bit_i = 0; bit_i < N; bit_i = bit_i + 1) begin
        if (bit_i >= (1 << lvl)) begin
          pfx_or[lvl+1][bit_i] = pfx_or[lvl][bit_i] | pfx_or[lvl][bit_i-(1<<lvl)];
        end
      end
    end
  end

  // Exclusive prefix: the inclusive prefix shifted up by one position.
  generate
    if (N == 1) begin : g_one
      assign above_o = 1'b0;
    end else begin : g_many
      assign above_o = {pfx_or[LEVELS][N-2:0], 1'b0};
    end
  endgenerate

  assign first_o = vec_i & ~above_o;

endmodule
