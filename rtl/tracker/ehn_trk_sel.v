// ehn_trk_sel: selection of one tracker entry into a registered select stage.
// Among the requesting entries (req_i) one is granted (gnt_o, one-hot) in a cycle where the
// stage loads, and its index and one-hot are registered (sel_idx_o, sel_oh_o) for the next
// stage's AND-OR field select. The arbiter is the only part that differs between the stages:
// OLDEST = 1 grants the entry with no older requester (age rows older_i from ehn_trk_age);
// OLDEST = 0 grants by round robin (ehn_rr_arb: the first requesting entry above the one
// granted last, wrapping around), so every requesting entry is granted within DEPTH grants.
// The owner of req_i clears the granted entry's request flag with gnt_o, so an entry is never
// selected twice. The stage loads when it is empty or its content is taken (take_i).
// Timing: oldest-first is per entry an AND of the requests with its age row and a DEPTH-input
// NOR (under 12 levels for 128 entries); round robin is two parallel-prefix lowest-set selects
// (about clog2(DEPTH) + 3 levels) and a 2:1 select. The one-hot encoder feeds only the index
// register; the field multiplexer that follows is in the next cycle.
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
  parameter OLDEST = 1;  // 1: oldest first (older_i), 0: round robin (older_i not read)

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
  wire [DEPTH-1:0] sel_win;
  wire [IDX_W-1:0] sel_win_idx;
  wire             sel_any;
  wire             sel_load;

  genvar ent_g;
  generate
    if (OLDEST != 0) begin : g_oldest
      // An entry is the oldest requester when no older entry requests.
      for (ent_g = 0; ent_g < DEPTH; ent_g = ent_g + 1) begin : g_ent
        assign sel_win[ent_g] = req_i[ent_g] & ~|(req_i & older_i[ent_g*DEPTH+:DEPTH]);
      end
      ehn_onehot_enc #(
        .N(DEPTH)
      ) u_enc (
        .onehot_i(sel_win),
        .idx_o   (sel_win_idx)
      );
    end else begin : g_rr
      wire older_unused;
      assign older_unused = ^older_i;
      ehn_rr_arb #(
        .N(DEPTH)
      ) u_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_i    (req_i),
        .take_i   (sel_load),
        .gnt_o    (sel_win),
        .gnt_idx_o(sel_win_idx)
      );
    end
  endgenerate

  assign sel_any  = |req_i;
  assign sel_load = ~sel_valid_q | take_i;
  assign gnt_o    = sel_win & {DEPTH{sel_load}};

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
      sel_oh_q <= sel_win;
    end
  end

  always @(posedge clk) begin
    if (sel_load & sel_any) begin
      sel_idx_q <= sel_win_idx;
    end
  end

  assign sel_valid_o = sel_valid_q;
  assign sel_idx_o   = sel_idx_q;
  assign sel_oh_o    = sel_oh_q;

endmodule
