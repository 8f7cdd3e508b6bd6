// ehn_sf_row_dec: SECDED decode of one snoop-filter set row (layout as in ehn_sf_row_enc).
// Every way's state word and tag word and the PLRU field are decoded in parallel by
// ehn_secded_dec. ent_o and plru_o are the corrected fields, way w as {valid, tag, state,
// owner, sharers}; lost_o marks the words with an uncorrectable error (bit w: way w's state
// word, bit WAYS+w: its tag word; such a word's ent_o bits are not to be trusted); corr_o and
// uncorr_o report a correctable / uncorrectable error anywhere in the row, PLRU included. An
// uncorrectable PLRU field is used as read: any value of the node bits is a legal PLRU state.
// Depth: the SECDED syndrome tree, column compare and correcting XOR of one word (the tag
// word, at most 30 data bits), plus an OR of 2*WAYS+1 flags for corr_o and uncorr_o.
// Latency: combinational. Handshakes: none.

module ehn_sf_row_dec #(
  parameter WAYS     = 16,  // ways per set
  parameter META_W   = 15,  // state word data bits {state, owner, sharers}
  parameter TAG_W    = 23,  // tag bits (the tag word has TAG_W + 1 data bits with valid)
  parameter PLRU_W   = 15,  // PLRU node bits (WAYS - 1)
  // Check-bit counts of the three words (ehn_secded_ecc_w of their data widths, given by the
  // caller so that this module needs no copy of the code's functions) and the row width.
  parameter META_ECC = 6,
  parameter TAGV_ECC = 6,
  parameter PLRU_ECC = 6,
  parameter ROW_W    = 837  // stored row bits: must equal the layout's (checked)
) (
  input  wire [                    ROW_W-1:0] row_i,    // row as stored
  output wire [WAYS*(META_W + TAG_W + 1)-1:0] ent_o,    // corrected entries
  output wire [                   PLRU_W-1:0] plru_o,   // corrected PLRU node bits
  output wire [                   2*WAYS-1:0] lost_o,   // uncorrectable words
  output wire                                 corr_o,   // some word had a corrected error
  output wire                                 uncorr_o  // some word is uncorrectable
);

  localparam TAGV_W = TAG_W + 1;
  localparam ENT_W = META_W + TAGV_W;
  localparam PLRU_DW = (PLRU_W < 8) ? 8 : PLRU_W;  // the SECDED minimum of 8 data bits
  localparam META_CW = META_W + META_ECC;
  localparam TAGV_CW = TAGV_W + TAGV_ECC;
  localparam WAY_CW = META_CW + TAGV_CW;
  localparam PLRU_CW = PLRU_DW + PLRU_ECC;
  localparam RW = WAYS * WAY_CW + PLRU_CW;

  generate
    if (ROW_W != RW) begin : g_bad_row_w
      $error("ehn_sf_row_dec: ROW_W does not match the row layout");
    end
  endgenerate

  wire [       2*WAYS-1:0] dec_word_corr;
  wire [      PLRU_DW-1:0] dec_plru_data;
  wire                     dec_plru_corr;
  wire                     dec_plru_uncorr;
  // The syndromes are not used: the error flags carry all the decoders' findings.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WAYS*META_ECC-1:0] dec_meta_syn;
  wire [WAYS*TAGV_ECC-1:0] dec_tagv_syn;
  wire [     PLRU_ECC-1:0] dec_plru_syn;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar way_g;
  generate
    for (way_g = 0; way_g < WAYS; way_g = way_g + 1) begin : g_way
      wire [TAGV_W-1:0] tagv;  // {tag, valid}, valid lowest

      ehn_secded_dec #(
        .DATA_W(META_W)
      ) u_meta_dec (
        .code_i      (row_i[way_g*WAY_CW+:META_CW]),
        .data_o      (ent_o[way_g*ENT_W+:META_W]),
        .syndrome_o  (dec_meta_syn[way_g*META_ECC+:META_ECC]),
        .err_corr_o  (dec_word_corr[way_g]),
        .err_uncorr_o(lost_o[way_g])
      );

      ehn_secded_dec #(
        .DATA_W(TAGV_W)
      ) u_tag_dec (
        .code_i      (row_i[way_g*WAY_CW+META_CW+:TAGV_CW]),
        .data_o      (tagv),
        .syndrome_o  (dec_tagv_syn[way_g*TAGV_ECC+:TAGV_ECC]),
        .err_corr_o  (dec_word_corr[WAYS+way_g]),
        .err_uncorr_o(lost_o[WAYS+way_g])
      );

      // Entry {valid, tag, meta}: the valid bit on top.
      assign ent_o[way_g*ENT_W+META_W+:TAGV_W] = {tagv[0], tagv[TAGV_W-1:1]};
    end
  endgenerate

  ehn_secded_dec #(
    .DATA_W(PLRU_DW)
  ) u_plru_dec (
    .code_i      (row_i[ROW_W-1:WAYS*WAY_CW]),
    .data_o      (dec_plru_data),
    .syndrome_o  (dec_plru_syn),
    .err_corr_o  (dec_plru_corr),
    .err_uncorr_o(dec_plru_uncorr)
  );

  generate
    if (PLRU_DW > PLRU_W) begin : g_plru_pad
      // The zero padding above the node bits carries no information once decoded.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PLRU_DW-PLRU_W-1:0] dec_plru_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      assign dec_plru_pad = dec_plru_data[PLRU_DW-1:PLRU_W];
    end
  endgenerate

  assign plru_o   = dec_plru_data[PLRU_W-1:0];
  assign corr_o   = |{dec_word_corr, dec_plru_corr};
  assign uncorr_o = |{lost_o, dec_plru_uncorr};

endmodule
