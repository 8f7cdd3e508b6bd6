// ehn_sync: two-flop synchronizer for level signals entering the clk domain.
// Each bit is synchronized on its own, so a multi-bit d_i must be a Gray code, a set of
// independent levels, or a value that is held stable while a synchronized control bit
// announces it (ehn_cdc_hs). Reset loads RESET_VAL into both stages.
// Latency: q_o follows a stable d_i after two to three clk edges. Handshakes: none.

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

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("ehn_sync: WIDTH must be at least 1");
    end
  endgenerate

  // First stage may go metastable; only the second stage is used.
  reg [WIDTH-1:0] sync_meta_q;
  reg [WIDTH-1:0] sync_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VAL;
      sync_out_q  <= RESET_VAL;
    end else begin
      sync_meta_q <= d_i;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign q_o = sync_out_q;

endmodule
