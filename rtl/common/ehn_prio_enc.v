// ehn_prio_enc: priority encoder, lowest set index wins.
// valid_o is high when any request is set; idx_o is the index of the lowest set request
// (0 when none). Built as a parallel-prefix lowest-bit select (ehn_first_one) followed by a
// one-hot encoder (ehn_onehot_enc): about 2*clog2(N)+1 gate levels, 15 for N = 128.
// Latency: combinational. Handshakes: none.

module ehn_prio_enc #(
  parameter N = 8
) (
  input  wire [                        N-1:0] req_i,    // requests
  output wire                                 valid_o,  // some request is set
  output wire [((N > 1) ? $clog2(N) : 1)-1:0] idx_o     // lowest set index
);

  generate
    if (N < 1) begin : g_bad_n
      $error("ehn_prio_enc: N must be at least 1");
    end
  endgenerate

  wire [N-1:0] prio_first;
  wire [N-1:0] prio_above;

  ehn_first_one #(
    .N(N)
  ) u_first (
    .vec_i  (req_i),
    .first_o(prio_first),
    .above_o(prio_above)
  );

  ehn_onehot_enc #(
    .N(N)
  ) u_enc (
    .onehot_i(prio_first),
    .idx_o   (idx_o)
  );

  // The top bit of the inclusive prefix OR is the OR of every request.
  assign valid_o = prio_above[N-1] | req_i[N-1];

endmodule
