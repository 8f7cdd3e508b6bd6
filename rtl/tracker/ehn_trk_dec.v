// ehn_trk_dec: enabled binary-to-one-hot decoder of a tracker entry index.
// oh_o has bit idx_i set when en_i is high and is zero otherwise. Used for every event that
// names an entry (allocation, action, read done, write done, completion, chain wake), so that
// the per-entry flag update is a bitwise vector operation.
// The index is split into a low and a high field, each predecoded to a one-hot vector (the
// enable folded into the high field's); output bit i is the AND of its two predecoded bits,
// written as en & (idx == i) over the fields, with no shifter.
// Latency: combinational, about 3 gate levels for DEPTH = 128 (2-input AND trees of 3 and 4
// bits, then one AND). Handshakes: none.

module ehn_trk_dec (
  en_i,
  idx_i,
  oh_o
);

  parameter DEPTH = 16;  // entries, power of 2

  localparam IDX_W = $clog2(DEPTH);
  localparam LO_W = IDX_W / 2;
  localparam HI_W = IDX_W - LO_W;
  localparam LO_N = 1 << LO_W;
  localparam HI_N = 1 << HI_W;

  input wire en_i;  // decode enable
  input wire [IDX_W-1:0] idx_i;  // entry index
  output wire [DEPTH-1:0] oh_o;  // one-hot entry vector, zero when en_i is low

  wire [LO_N-1:0] dec_lo;  // one-hot of idx_i[LO_W-1:0]
  wire [HI_N-1:0] dec_hi;  // one-hot of idx_i[IDX_W-1:LO_W], and en_i

  genvar lo_g;
  genvar hi_g;
  generate
    for (lo_g = 0; lo_g < LO_N; lo_g = lo_g + 1) begin : g_lo
      localparam [LO_W-1:0] LO_VAL = lo_g;
      assign dec_lo[lo_g] = (idx_i[LO_W-1:0] == LO_VAL);
    end
    for (hi_g = 0; hi_g < HI_N; hi_g = hi_g + 1) begin : g_hi
      localparam [HI_W-1:0] HI_VAL = hi_g;
      assign dec_hi[hi_g] = en_i & (idx_i[IDX_W-1:LO_W] == HI_VAL);
    end
    for (hi_g = 0; hi_g < HI_N; hi_g = hi_g + 1) begin : g_out_hi
      for (lo_g = 0; lo_g < LO_N; lo_g = lo_g + 1) begin : g_out_lo
        assign oh_o[hi_g*LO_N+lo_g] = dec_hi[hi_g] & dec_lo[lo_g];
      end
    end
  endgenerate

endmodule
