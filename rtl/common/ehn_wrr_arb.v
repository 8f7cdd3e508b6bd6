// ehn_wrr_arb: weighted round-robin arbiter over N requesters.
// Like ehn_rr_arb (masked/unmasked double priority, combinational one-hot grant), but a
// requester keeps the grant for up to weight consecutive takes (weight 0 acts as 1) while it
// keeps requesting; after its last take, or when it stops requesting, priority moves past it.
// Registered state: the priority mask, the one-hot holder of the current turn and its take
// count. "Turn used up" is evaluated per requester in parallel with the grant tree and then
// selected by the grant, so the weight compare does not follow the grant in series.
// Latency: combinational grant; priority and count updated on the clock edge of a take.
// Handshakes: take_i acknowledges the current grant.

module ehn_wrr_arb #(
  parameter N        = 4,
  parameter WEIGHT_W = 4
) (
  input  wire                                 clk,
  input  wire                                 rst_n,
  // Requests, per-requester weights and acknowledge of the current grant
  input  wire [                        N-1:0] req_i,
  input  wire [               N*WEIGHT_W-1:0] weight_i,
  input  wire                                 take_i,
  // Grant
  output wire [                        N-1:0] gnt_o,
  output wire [((N > 1) ? $clog2(N) : 1)-1:0] gnt_idx_o
);

  generate
    if (N < 1 || N > 256) begin : g_bad_n
      $error("ehn_wrr_arb: N must be 1 to 256");
    end
    if (WEIGHT_W < 1 || WEIGHT_W > 16) begin : g_bad_weight_w
      $error("ehn_wrr_arb: WEIGHT_W must be 1 to 16");
    end
  endgenerate

  reg  [       N-1:0] wrr_mask_q;
  reg  [       N-1:0] wrr_mask_d;
  reg  [       N-1:0] wrr_hold_q;
  reg  [       N-1:0] wrr_hold_d;
  reg  [WEIGHT_W-1:0] wrr_cnt_q;
  reg  [WEIGHT_W-1:0] wrr_cnt_d;
  wire [       N-1:0] wrr_req_masked;
  wire [       N-1:0] wrr_first_masked;
  wire [       N-1:0] wrr_above_masked;
  wire [       N-1:0] wrr_first_all;
  wire [       N-1:0] wrr_above_all;
  wire [       N-1:0] wrr_above_gnt;
  wire                wrr_use_masked;
  wire [       N-1:0] wrr_turn_done;
  wire                wrr_gnt_done;
  wire                wrr_gnt_same;
  wire [WEIGHT_W-1:0] wrr_cnt_inc;

  // The holder is always the lowest enabled position of the mask (the mask is set to
  // "holder and above" while its turn lasts), so it wins the masked select while it asks.
  assign wrr_req_masked = req_i & wrr_mask_q;
  assign wrr_use_masked = |wrr_req_masked;

  ehn_first_one #(
    .N(N)
  ) u_first_masked (
    .vec_i  (wrr_req_masked),
    .first_o(wrr_first_masked),
    .above_o(wrr_above_masked)
  );

  ehn_first_one #(
    .N(N)
  ) u_first_all (
    .vec_i  (req_i),
    .first_o(wrr_first_all),
    .above_o(wrr_above_all)
  );

  assign gnt_o         = wrr_use_masked ? wrr_first_masked : wrr_first_all;
  assign wrr_above_gnt = wrr_use_masked ? wrr_above_masked : wrr_above_all;
  assign wrr_gnt_same  = |(gnt_o & wrr_hold_q);
  assign wrr_cnt_inc   = wrr_cnt_q + 1'b1;

  // Per requester: does a take now use up its turn? The holder has had wrr_cnt_q takes,
  // any other requester none. A weight of 0 or 1 ends the turn at the first take.
  genvar req_g;
  generate
    for (req_g = 0; req_g < N; req_g = req_g + 1) begin : g_turn
      wire [WEIGHT_W-1:0] weight = weight_i[req_g*WEIGHT_W+:WEIGHT_W];
      assign wrr_turn_done[req_g] = wrr_hold_q[req_g] ? (wrr_cnt_inc >= weight) : (weight <= 1);
    end
  endgenerate

  assign wrr_gnt_done = |(gnt_o & wrr_turn_done);

  // On a take: a used-up turn moves priority past the grant; otherwise the granted requester
  // becomes (or stays) the holder and keeps the lowest enabled position.
  always @* begin
    wrr_mask_d = wrr_mask_q;
    wrr_hold_d = wrr_hold_q;
    wrr_cnt_d  = wrr_cnt_q;
    if (take_i && |req_i) begin
      if (wrr_gnt_done) begin
        wrr_mask_d = wrr_above_gnt;
        wrr_hold_d = {N{1'b0}};
        wrr_cnt_d  = {WEIGHT_W{1'b0}};
      end else begin
        wrr_mask_d = wrr_above_gnt | gnt_o;
        wrr_hold_d = gnt_o;
        wrr_cnt_d  = wrr_gnt_same ? wrr_cnt_inc : {{(WEIGHT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_mask_q <= {N{1'b1}};
      wrr_hold_q <= {N{1'b0}};
      wrr_cnt_q  <= {WEIGHT_W{1'b0}};
    end else begin
      wrr_mask_q <= wrr_mask_d;
      wrr_hold_q <= wrr_hold_d;
      wrr_cnt_q  <= wrr_cnt_d;
    end
  end

  ehn_onehot_enc #(
    .N(N)
  ) u_idx (
    .onehot_i(gnt_o),
    .idx_o   (gnt_idx_o)
  );

endmodule
