// ehn_parity: even parity bit of a word.
// par_o is the XOR of every bit of data_i, so {par_o, data_i} has an even number of ones.
// The reduction is a balanced XOR tree of clog2(WIDTH) levels.
// Latency: combinational. Handshakes: none.

module ehn_parity #(
  parameter WIDTH = 8
) (
  input  wire [WIDTH-1:0] data_i,  // protected word
  output wire             par_o    // even parity bit
);

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("ehn_parity: WIDTH must be at least 1");
    end
  endgenerate

  assign par_o = ^data_i;

endmodule
