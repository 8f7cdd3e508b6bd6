// ehn_sf_row_enc: SECDED encode of one snoop-filter set row.
// Row layout (low bits first): way 0 code word, way 1, ..., way WAYS-1, PLRU code word. Each
// way's entry (ENT_W bits) and the PLRU node bits (zero-extended to at least the SECDED
// minimum of 8 data bits) are encoded by ehn_secded_enc. A way marked in poison_i (it read back
// with an uncorrectable error) is written with code bits 0 and 1 inverted, a double error, so
// that the error stays visible to later reads instead of being rewritten as good data.
// Depth: one SECDED XOR tree (about 6 levels for 38 bits) and the poison XOR.
// Latency: combinational. Handshakes: none.

module ehn_sf_row_enc (
  ent_i,
  plru_i,
  poison_i,
  row_o
);

  parameter WAYS = 16;  // ways per set
  parameter ENT_W = 38;  // bits of one way's entry
  parameter PLRU_W = 15;  // PLRU node bits (WAYS - 1)

  `include "ehn_secded.vh"

  localparam PLRU_DW = (PLRU_W < EHN_SECDED_MIN_K) ? EHN_SECDED_MIN_K : PLRU_W;
  localparam ENT_CW = ENT_W + ehn_secded_ecc_w(ENT_W);
  localparam PLRU_CW = PLRU_DW + ehn_secded_ecc_w(PLRU_DW);
  localparam ROW_W = WAYS * ENT_CW + PLRU_CW;
  // Two code bits inverted: every double error is detected and never corrected.
  localparam [ENT_CW-1:0] POISON_MASK = {{(ENT_CW - 2) {1'b0}}, 2'b11};

  // Decoded row in, code words out
  input wire [WAYS*ENT_W-1:0] ent_i;  // way w at [w*ENT_W +: ENT_W]
  input wire [PLRU_W-1:0] plru_i;  // tree PLRU node bits
  input wire [WAYS-1:0] poison_i;  // ways to keep marked as uncorrectable
  output wire [ROW_W-1:0] row_o;  // row as stored

  wire [PLRU_DW-1:0] enc_plru_data;

  generate
    if (PLRU_DW > PLRU_W) begin : g_plru_pad
      assign enc_plru_data = {{(PLRU_DW - PLRU_W) {1'b0}}, plru_i};
    end else begin : g_plru_nopad
      assign enc_plru_data = plru_i;
    end
  endgenerate

  genvar way_g;
  generate
    for (way_g = 0; way_g < WAYS; way_g = way_g + 1) begin : g_way
      wire [ENT_CW-1:0] way_code;

      ehn_secded_enc #(
        .DATA_W(ENT_W)
      ) u_enc (
        .data_i(ent_i[way_g*ENT_W+:ENT_W]),
        .code_o(way_code)
      );

      assign row_o[way_g*ENT_CW+:ENT_CW] = way_code ^ (POISON_MASK & {ENT_CW{poison_i[way_g]}});
    end
  endgenerate

  ehn_secded_enc #(
    .DATA_W(PLRU_DW)
  ) u_plru_enc (
    .data_i(enc_plru_data),
    .code_o(row_o[ROW_W-1:WAYS*ENT_CW])
  );

endmodule
