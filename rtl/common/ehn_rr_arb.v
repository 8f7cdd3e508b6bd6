// ehn_rr_arb: round-robin arbiter over N requesters.
// gnt_o is one-hot (zero when nothing requests) and combinational from req_i and a registered
// priority mask. Masked/unmasked double priority: the mask enables the requesters above the
// last taken grant; the lowest masked request wins, or, when no masked requester asks, the
// lowest request overall. Both selects are parallel-prefix trees (ehn_first_one), so req_i to
// gnt_o is about clog2(N)+3 gate levels and gnt_idx_o clog2(N) more.
// When take_i is high with a grant, the mask moves past the granted requester; without take_i
// the grant may change with req_i and the priority holds.
// Latency: combinational grant, priority updated on the clock edge of a take.
// Handshakes: take_i acknowledges the current grant.

module ehn_rr_arb #(
  parameter N = 4
) (
  input  wire                                 clk,
  input  wire                                 rst_n,
  // Requests and acknowledge of the current grant
  input  wire [                        N-1:0] req_i,
  input  wire                                 take_i,
  // Grant
  output wire [                        N-1:0] gnt_o,
  output wire [((N > 1) ? $clog2(N) : 1)-1:0] gnt_idx_o
);

  generate
    if (N < 1 || N > 256) begin : g_bad_n
      $error("ehn_rr_arb: N must be 1 to 256");
    end
  endgenerate

  reg  [N-1:0] arb_mask_q;
  reg  [N-1:0] arb_mask_d;
  wire [N-1:0] arb_req_masked;
  wire [N-1:0] arb_first_masked;
  wire [N-1:0] arb_above_masked;
  wire [N-1:0] arb_first_all;
  wire [N-1:0] arb_above_all;
  wire         arb_use_masked;

  assign arb_req_masked = req_i & arb_mask_q;
  assign arb_use_masked = |arb_req_masked;

  ehn_first_one #(
    .N(N)
  ) u_first_masked (
    .vec_i  (arb_req_masked),
    .first_o(arb_first_masked),
    .above_o(arb_above_masked)
  );

  ehn_first_one #(
    .N(N)
  ) u_first_all (
    .vec_i  (req_i),
    .first_o(arb_first_all),
    .above_o(arb_above_all)
  );

  assign gnt_o = arb_use_masked ? arb_first_masked : arb_first_all;

  // The positions above the grant are the exclusive prefix of the winning vector.
  always @* begin
    arb_mask_d = arb_mask_q;
    if (take_i && |req_i) begin
      arb_mask_d = arb_use_masked ? arb_above_masked : arb_above_all;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask_q <= {N{1'b1}};
    end else begin
      arb_mask_q <= arb_mask_d;
    end
  end

  ehn_onehot_enc #(
    .N(N)
  ) u_idx (
    .onehot_i(gnt_o),
    .idx_o   (gnt_idx_o)
  );

endmodule
