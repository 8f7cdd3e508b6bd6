// ehn_sf_row_enc: SECDED encode of one snoop-filter set row.
// Row layout (low bits first): way 0 state word, way 0 tag word, way 1 state word, ..., PLRU
// code word. A way's entry ent_i is {valid, tag, state, owner, sharers}; its state word
// protects {state, owner, sharers} (META_W bits), its tag word {tag, valid} with valid lowest
// (TAG_W + 1 bits); the PLRU node bits are zero-extended to at least the SECDED minimum of 8
// data bits. Each word is encoded by ehn_secded_enc. A word marked in lost_i (it read back with
// an uncorrectable error; bit w: way w's state word, WAYS+w: its tag word) is written with
// code bits 0 and 1 inverted, a double error, so that the error stays visible to later reads
// instead of being rewritten as good data.
// Depth: one SECDED XOR tree (about 5 levels for 30 bits) and the lost-word XOR.
// Latency: combinational. Handshakes: none.

module ehn_sf_row_enc #(
  parameter WAYS     = 16,  // ways per set
  parameter META_W   = 15,  // state word data bits
  parameter TAG_W    = 23,  // tag bits
  parameter PLRU_W   = 15,  // PLRU node bits (WAYS - 1)
  // Check-bit counts of the three words (ehn_secded_ecc_w of their data widths, given by the
  // caller so that this module needs no copy of the code's functions) and the row width.
  parameter META_ECC = 6,
  parameter TAGV_ECC = 6,
  parameter PLRU_ECC = 6,
  parameter ROW_W    = 837  // stored row bits: must equal the layout's (checked)
) (
  input  wire [WAYS*(META_W + TAG_W + 1)-1:0] ent_i,   // way w at [w*ENT_W +: ENT_W]
  input  wire [                   PLRU_W-1:0] plru_i,  // tree PLRU node bits
  input  wire [                   2*WAYS-1:0] lost_i,  // words to keep uncorrectable
  output wire [                    ROW_W-1:0] row_o    // row as stored
);

  localparam TAGV_W = TAG_W + 1;
  localparam ENT_W = META_W + TAGV_W;
  localparam PLRU_DW = (PLRU_W < 8) ? 8 : PLRU_W;  // the SECDED minimum of 8 data bits
  localparam META_CW = META_W + META_ECC;
  localparam TAGV_CW = TAGV_W + TAGV_ECC;
  localparam WAY_CW = META_CW + TAGV_CW;
  localparam PLRU_CW = PLRU_DW + PLRU_ECC;
  localparam RW = WAYS * WAY_CW + PLRU_CW;
  // Two code bits inverted: every double error is detected and never corrected.
  localparam [META_CW-1:0] META_LOST = {{(META_CW - 2) {1'b0}}, 2'b11};
  localparam [TAGV_CW-1:0] TAGV_LOST = {{(TAGV_CW - 2) {1'b0}}, 2'b11};

  generate
    if (ROW_W != RW) begin : g_bad_row_w
      $error("ehn_sf_row_enc: ROW_W does not match the row layout");
    end
  endgenerate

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
      wire [  ENT_W-1:0] ent = ent_i[way_g*ENT_W+:ENT_W];
      wire [META_CW-1:0] meta_code;
      wire [TAGV_CW-1:0] tagv_code;

      ehn_secded_enc #(
        .DATA_W(META_W)
      ) u_meta_enc (
        .data_i(ent[META_W-1:0]),
        .code_o(meta_code)
      );

      // Tag word data {tag, valid}: the entry's valid bit (its top bit) lowest.
      ehn_secded_enc #(
        .DATA_W(TAGV_W)
      ) u_tag_enc (
        .data_i({ent[ENT_W-2:META_W], ent[ENT_W-1]}),
        .code_o(tagv_code)
      );

      assign row_o[way_g*WAY_CW+:META_CW] = meta_code ^ (META_LOST & {META_CW{lost_i[way_g]}});
      assign row_o[way_g*WAY_CW+META_CW+:TAGV_CW] =
          tagv_code ^ (TAGV_LOST & {TAGV_CW{lost_i[WAYS+way_g]}});
    end
  endgenerate

  ehn_secded_enc #(
    .DATA_W(PLRU_DW)
  ) u_plru_enc (
    .data_i(enc_plru_data),
    .code_o(row_o[ROW_W-1:WAYS*WAY_CW])
  );

endmodule
