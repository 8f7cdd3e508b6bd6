// ehn_trk_dec: enabled binary-to-one-hot decoder of a tracker entry index.
// oh_o has bit idx_i set when en_i is high and is zero otherwise. Used for every event that
// names an entry (allocation, action, read done, write done, completion, chain wake), so that
// the per-entry flag update is a bitwise vector operation.
// Latency: combinational, about 3 gate levels for DEPTH = 128 (two predecoded halves and an
// AND). Handshakes: none.

module ehn_trk_dec (
  en_i,
  idx_i,
  oh_o
);

  parameter DEPTH = 16;  // entries, power of 2

  localparam IDX_W = $clog2(DEPTH);

  input wire en_i;  // decode enable
  input wire [IDX_W-1:0] idx_i;  // entry index
  output wire [DEPTH-1:0] oh_o;  // one-hot entry vector, zero when en_i is low

  localparam [DEPTH-1:0] DEC_ONE = {{(DEPTH - 1) {1'b0}}, 1'b1};

  assign oh_o = en_i ? (DEC_ONE << idx_i) : {DEPTH{1'b0}};

endmodule
