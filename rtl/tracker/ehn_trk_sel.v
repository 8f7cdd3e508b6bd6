// ehn_trk_sel: age-class selection of one tracker entry into a registered select stage.
// Among the requesting entries (req_i) those of the oldest age class that requests are
// eligible (classes cls_i from ehn_trk_age, thermometer codes), and the round-robin arbiter
// (ehn_rr_arb) grants the first eligible entry above the one granted last, wrapping around.
// So an entry is granted before every entry at least one age class younger, and among
// entries of one class none waits more than DEPTH grants. The grant (gnt_o, one-hot) is given
// in a cycle where the stage loads, and the granted entry's index and one-hot are registered
// (sel_idx_o, sel_oh_o) for the next stage's AND-OR field select. The owner of req_i clears
// the granted entry's request flag with gnt_o, so an entry is never selected twice. The stage
// loads when it is empty or its content is taken (take_i).
// Timing: per class bit a DEPTH-input OR of the requests of that class (clog2(DEPTH) levels),
// per entry a CLS_W-input AND-NOR against its class, then the arbiter's two parallel-prefix
// lowest-set selects and a 2:1 select (about clog2(DEPTH) + 3 levels): under 20 levels at 128
// entries. The one-hot encoder feeds only the index register; the field multiplexer that
// follows is in the next cycle.
// Latency: an entry requesting in cycle t is at sel_idx_o from cycle t+1 at the earliest.
// Handshakes: take_i is only high with sel_valid_o; sel_valid_o, sel_idx_o and sel_oh_o hold
// until then.

module ehn_trk_sel (
  clk,
  rst_n,
  req_i,
  cls_i,
  take_i,
  gnt_o,
  sel_valid_o,
  sel_idx_o,
  sel_oh_o
);

  parameter DEPTH = 16;  // entries, power of 2
  parameter CLS_W = 3;  // age-class thermometer bits per entry (ehn_trk_age)

  localparam IDX_W = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  // Requests and age classes
  input wire [DEPTH-1:0] req_i;  // entries asking for this stage
  input wire [DEPTH*CLS_W-1:0] cls_i;  // entry i's class at [i*CLS_W +: CLS_W]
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
  wire [DEPTH-1:0] sel_elig;  // requesting entries of the oldest requesting class
  wire [DEPTH-1:0] sel_win;
  wire [IDX_W-1:0] sel_win_idx;
  wire             sel_any;
  wire             sel_load;

  ehn_trk_old #(
    .DEPTH(DEPTH),
    .CLS_W(CLS_W)
  ) u_old (
    .req_i (req_i),
    .cls_i (cls_i),
    .elig_o(sel_elig)
  );

  ehn_rr_arb #(
    .N(DEPTH)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (sel_elig),
    .take_i   (sel_load),
    .gnt_o    (sel_win),
    .gnt_idx_o(sel_win_idx)
  );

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
