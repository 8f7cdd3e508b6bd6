// ehn_trk_sel: oldest-first selection of one tracker entry into a registered select stage.
// Among the requesting entries (req_i), the one with no older requester (age rows older_i
// from ehn_trk_age) is the oldest; it is granted (gnt_o, one-hot) in a cycle where the stage
// loads, and its index and one-hot are registered (sel_idx_o, sel_oh_o) for the next stage's
// AND-OR field select. The
// owner of req_i clears the granted entry's request flag with gnt_o, so an entry is never
// selected twice. The stage loads when it is empty or its content is taken (take_i).
// Timing: per entry an AND of the requests with its age row and a DEPTH-input NOR (about 5
// gate levels plus the fan-out of req_i, under 12 for 128 entries), then the one-hot encoder
// (clog2(DEPTH) levels) into the index register. The 128-wide select and the field
// multiplexer that follows are in different cycles.
// Latency: an entry requesting in cycle t is at sel_idx_o from cycle t+1 at the earliest.
// Handshakes: take_i is only high with sel_valid_o; sel_valid_o, sel_idx_o and sel_oh_o hold
// until then.

module ehn_trk_sel (
  clk,
  rst_n,
  req_i,
  older_i,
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
  // Requests and age order
  input wire [DEPTH-1:0] req_i;  // entries asking for this stage
  input wire [DEPTH*DEPTH-1:0] older_i;  // [i*DEPTH+j]: entry j is older than entry i
  // Grant to the entry flags
  output wire [DEPTH-1:0] gnt_o;  // one-hot, zero when the stage does not load
  // Registered selection to the next stage
  input wire take_i;  // the next stage takes the selection
  output wire sel_valid_o;  // a selection is held
  output wire [IDX_W-1:0] sel_idx_o;  // the selected entry
  output wire [DEPTH-1:0] sel_oh_o;  // the same, one-hot

  reg              sel_valid_q;
  reg              sel_valid_d;
  reg  [IDX_W-1:0] sel_idx_q;
  reg  [DEPTH-1:0] sel_oh_q;
  wire [DEPTH-1:0] sel_oldest;
  wire [IDX_W-1:0] sel_oldest_idx;
  wire             sel_any;
  wire             sel_load;

  // An entry is the oldest requester when no older entry requests.
  genvar ent_g;
  generate
    for (ent_g = 0; ent_g < DEPTH; ent_g = ent_g + 1) begin : g_ent
      assign sel_oldest[ent_g] = req_i[ent_g] & ~|(req_i & older_i[ent_g*DEPTH+:DEPTH]);
    end
  endgenerate

  assign sel_any  = |req_i;
  assign sel_load = ~sel_valid_q | take_i;
  assign gnt_o    = sel_oldest & {DEPTH{sel_load}};

  ehn_onehot_enc #(
    .N(DEPTH)
  ) u_enc (
    .onehot_i(sel_oldest),
    .idx_o   (sel_oldest_idx)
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
      sel_oh_q <= sel_oldest;
    end
  end

  always @(posedge clk) begin
    if (sel_load & sel_any) begin
      sel_idx_q <= sel_oldest_idx;
    end
  end

  assign sel_valid_o = sel_valid_q;
  assign sel_idx_o   = sel_idx_q;
  assign sel_oh_o    = sel_oh_q;

endmodule
