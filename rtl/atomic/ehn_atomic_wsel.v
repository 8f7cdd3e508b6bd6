// ehn_atomic_wsel: one-hot select of one 64-bit word of a 512-bit line (combinational).
// Word k is line_i[64k+63:64k] (bytes 8k to 8k+7); sel_i[k] selects it. sel_i must be one-hot
// or zero (zero gives a zero word). An AND-OR select: three OR levels after the AND.
// Latency: none. Handshakes: none.

module ehn_atomic_wsel (
  input  wire [  7:0] sel_i,   // one-hot word select
  input  wire [511:0] line_i,  // the line, word 0 in bits 63:0
  output reg  [ 63:0] word_o   // the selected word
);

  integer k;

  always @* begin
    word_o = 64'd0;
    for (k = 0; k < 8; k = k + 1) begin
      word_o = word_o | ({64{sel_i[k]}} & line_i[64*k+:64]);
    end
  end

endmodule
