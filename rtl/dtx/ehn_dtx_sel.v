// ehn_dtx_sel: source choice of one destination in direct transfer. N_SRC line sources offer
// a line each (registered requests and queue words); a round-robin arbiter (ehn_rr_arb)
// grants one, and while the destination has room in this cycle the grant is the take and
// the granted word is selected by a one-hot AND-OR select for the destination's register.
// Used by the port slots (ehn_dtx_dq) and the atomic line register (ehn_dtx_at).
// Latency: combinational; the arbiter's priority moves on the clock edge of a push.
// Handshakes: req_i/take_o (take_o is a subset of req_i, at most one bit, and follows
// room_i); push_o: a line is written into the destination's register in this cycle.

module ehn_dtx_sel (
  clk,
  rst_n,
  req_i,
  word_i,
  room_i,
  take_o,
  push_o,
  word_o
);

  parameter N_SRC = 3;  // line sources, 2 to 7

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam IDX_W = $clog2(N_SRC);

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Lines offered by the sources
  input wire [N_SRC-1:0] req_i;
  input wire [N_SRC*DTX_Q_W-1:0] word_i;
  // The destination's register can take a line in this cycle
  input wire room_i;
  // Choice
  output wire [N_SRC-1:0] take_o;
  output wire push_o;
  output reg [DTX_Q_W-1:0] word_o;

  generate
    if (N_SRC < 2 || N_SRC > 7) begin : g_bad_n_src
      $error("ehn_dtx_sel: N_SRC must be 2 to 7");
    end
  endgenerate

  wire    [N_SRC-1:0] sel_gnt;
  integer             src;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [IDX_W-1:0] sel_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_rr_arb #(
    .N(N_SRC)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (req_i),
    .take_i   (push_o),
    .gnt_o    (sel_gnt),
    .gnt_idx_o(sel_gnt_idx)
  );

  assign take_o = sel_gnt & {N_SRC{room_i}};
  assign push_o = room_i & |req_i;

  always @* begin
    word_o = {DTX_Q_W{1'b0}};
    for (src = 0; src < N_SRC; src = src + 1) begin
      word_o = word_o | ({DTX_Q_W{sel_gnt[src]}} & word_i[src*DTX_Q_W+:DTX_Q_W]);
    end
  end

endmodule
