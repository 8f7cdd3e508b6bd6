// ehn_trk_rr: round-robin selection of one tracker entry into a registered select stage.
// Among the requesting entries (req_i) the round-robin arbiter (ehn_rr_arb) grants the first
// one above the entry granted last, wrapping around, so every requesting entry is granted
// within DEPTH grants (no starvation) without an age order. The grant (gnt_o, one-hot) is
// given in a cycle where the stage loads; the granted entry's index and one-hot are
// registered (sel_idx_o, sel_oh_o) for the next stage's AND-OR field select. The owner of
// req_i clears the granted entry's request flag with gnt_o, so an entry is never selected
// twice. The stage loads when it is empty or its content is taken (take_i).
// Timing: two parallel-prefix lowest-set selects (about clog2(DEPTH) + 3 levels) and a 2:1
// select to gnt_o; the index encoder feeds only the register.
// Latency: an entry requesting in cycle t is at sel_idx_o from cycle t+1 at the earliest.
// Handshakes: take_i is only high with sel_valid_o; sel_valid_o, sel_idx_o and sel_oh_o hold
// until then.

module ehn_trk_rr (
  clk,
  rst_n,
  req_i,
  take_i,
  gnt_o,
  sel_valid_o,
  sel_idx_o,
  sel_oh_o
);

  parameter DEPTH = 16;  // entries, power of 2

  localparam IDX_W = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  input wire [DEPTH-1:0] req_i;  // entries asking for this stage
  output wire [DEPTH-1:0] gnt_o;  // one-hot, zero when the stage does not load
  input wire take_i;  // the next stage takes the selection
  output wire sel_valid_o;  // a selection is held
  output wire [IDX_W-1:0] sel_idx_o;  // the selected entry
  output wire [DEPTH-1:0] sel_oh_o;  // the same, one-hot

  reg              sel_valid_q;
  reg              sel_valid_d;
  reg  [IDX_W-1:0] sel_idx_q;
  reg  [DEPTH-1:0] sel_oh_q;
  wire [DEPTH-1:0] sel_arb_gnt;
  wire [IDX_W-1:0] sel_arb_idx;
  wire             sel_any;
  wire             sel_load;

  assign sel_any  = |req_i;
  assign sel_load = ~sel_valid_q | take_i;
  assign gnt_o    = sel_arb_gnt & {DEPTH{sel_load}};

  ehn_rr_arb #(
    .N(DEPTH)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (req_i),
    .take_i   (sel_load),
    .gnt_o    (sel_arb_gnt),
    .gnt_idx_o(sel_arb_idx)
  );

  always @* begin
    sel_valid_d = sel_valid_q;
    if (sel_load) begin
      sel_valid_d = sel_any;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= sel_valid_d;
    end
  end

  // The one-hot is cleared when the stage empties, so it is zero while sel_valid_o is low.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_oh_q <= {DEPTH{1'b0}};
    end else if (sel_load) begin
      sel_oh_q <= sel_arb_gnt;
    end
  end

  always @(posedge clk) begin
    if (sel_load & sel_any) begin
      sel_idx_q <= sel_arb_idx;
    end
  end

  assign sel_valid_o = sel_valid_q;
  assign sel_idx_o   = sel_idx_q;
  assign sel_oh_o    = sel_oh_q;

endmodule
