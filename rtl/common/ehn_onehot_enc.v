// ehn_onehot_enc: index of the set bit of a one-hot vector.
// Bit b of idx_o is the OR of every onehot_i[i] whose index i has bit b set: one OR reduction
// (a balanced tree of clog2(N) levels) per index bit. A zero input gives index 0; an input
// with more than one bit set gives the OR of their indices (the bound one-hot checkers flag
// that case where the input must be one-hot).
// Latency: combinational. Handshakes: none.

module ehn_onehot_enc #(
  parameter N = 8
) (
  input  wire [                        N-1:0] onehot_i,  // one-hot or zero
  output wire [((N > 1) ? $clog2(N) : 1)-1:0] idx_o      // index of the set bit
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  generate
    if (N < 1) begin : g_bad_n
      $error("ehn_onehot_enc: N must be at least 1");
    end
  endgenerate

  // Constant mask of the indices whose bit b is set.
  function [N-1:0] idx_bit_mask;
    input integer bit_b;
    integer ent_i;
    begin
      idx_bit_mask = {N{1'b0}};
      for (ent_i = 0; ent_i < N; ent_i = ent_i + 1) begin
        idx_bit_mask[ent_i] = ((ent_i >> bit_b) & 1) == 1;
      end
    end
  endfunction

  genvar bit_g;
  generate
    for (bit_g = 0; bit_g < IDX_W; bit_g = bit_g + 1) begin : g_bit
      assign idx_o[bit_g] = |(onehot_i & idx_bit_mask(bit_g));
    end
  endgenerate

endmodule
