// Formal model of ehn_sync with metastability (substituted for rtl/common/ehn_sync.v by
// cdc_rr.f; same module name, parameters and ports). Each bit of the first stage takes, at an
// edge of clk, the new value of d_i or the value d_i had at the previous edge of clk, chosen
// freely by the solver, when d_i changed since that edge (a change inside the setup window
// resolves to either level); an unchanged bit is taken as it is. The second stage copies the
// first. So q_o follows a change of d_i after two or three clk edges, each bit on its own.
// Reset loads RESET_VAL into both stages, as in the cell. Latency: two to three clk edges.
// Handshakes: none.

module ehn_sync #(
  parameter             WIDTH     = 1,
  parameter [WIDTH-1:0] RESET_VAL = {WIDTH{1'b0}}
) (
  // Destination clock and reset
  input  wire             clk,
  input  wire             rst_n,
  // Asynchronous input and synchronized output
  input  wire [WIDTH-1:0] d_i,
  output wire [WIDTH-1:0] q_o
);

  (* anyseq *)reg  [WIDTH-1:0] sync_pick_new;  // per bit: the changed bit resolves to d_i
  reg  [WIDTH-1:0] sync_last_q;  // d_i at the previous edge of clk
  reg  [WIDTH-1:0] sync_meta_q;
  reg  [WIDTH-1:0] sync_out_q;
  wire [WIDTH-1:0] sync_chg;
  wire [WIDTH-1:0] sync_meta_d;

  assign sync_chg = d_i ^ sync_last_q;
  assign sync_meta_d = (d_i & ~sync_chg) | (sync_chg & ((d_i & sync_pick_new) |
                                                        (sync_last_q & ~sync_pick_new)));

  // Follows d_i at every edge, in reset too (the input flop keeps sampling).
  always @(posedge clk) begin
    sync_last_q <= d_i;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VAL;
      sync_out_q  <= RESET_VAL;
    end else begin
      sync_meta_q <= sync_meta_d;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign q_o = sync_out_q;

endmodule
