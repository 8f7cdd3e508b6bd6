// ehn_sf_row_dec: SECDED decode of one snoop-filter set row (layout as in ehn_sf_row_enc).
// Every way and the PLRU field are decoded in parallel by ehn_secded_dec. ent_o and plru_o are
// the corrected fields; poison_o marks the ways with an uncorrectable error (their ent_o is not
// to be trusted); corr_o and uncorr_o report a correctable / uncorrectable error anywhere in
// the row, PLRU field included. An uncorrectable PLRU field is used as read: any value of the
// node bits is a legal PLRU state.
// Depth: the SECDED syndrome tree, column compare and correcting XOR of one way, plus an OR of
// WAYS+1 flags for corr_o and uncorr_o.
// Latency: combinational. Handshakes: none.

module ehn_sf_row_dec (
  row_i,
  ent_o,
  plru_o,
  poison_o,
  corr_o,
  uncorr_o
);

  parameter WAYS = 16;  // ways per set
  parameter ENT_W = 38;  // bits of one way's entry
  parameter PLRU_W = 15;  // PLRU node bits (WAYS - 1)

  `include "ehn_secded.vh"

  localparam PLRU_DW = (PLRU_W < EHN_SECDED_MIN_K) ? EHN_SECDED_MIN_K : PLRU_W;
  localparam ENT_ECC = ehn_secded_ecc_w(ENT_W);
  localparam PLRU_ECC = ehn_secded_ecc_w(PLRU_DW);
  localparam ENT_CW = ENT_W + ENT_ECC;
  localparam PLRU_CW = PLRU_DW + PLRU_ECC;
  localparam ROW_W = WAYS * ENT_CW + PLRU_CW;

  // Row as stored in, decoded row and error report out
  input wire [ROW_W-1:0] row_i;
  output wire [WAYS*ENT_W-1:0] ent_o;  // corrected entries, way w at [w*ENT_W +: ENT_W]
  output wire [PLRU_W-1:0] plru_o;  // corrected PLRU node bits
  output wire [WAYS-1:0] poison_o;  // way w had an uncorrectable error
  output wire corr_o;  // some field had a corrected single-bit error
  output wire uncorr_o;  // some field had an uncorrectable error

  wire [        WAYS-1:0] dec_way_corr;
  wire [     PLRU_DW-1:0] dec_plru_data;
  wire                    dec_plru_corr;
  wire                    dec_plru_uncorr;
  // The syndromes are not used: the error flags carry all the decoder's findings.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WAYS*ENT_ECC-1:0] dec_way_syn;
  wire [    PLRU_ECC-1:0] dec_plru_syn;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar way_g;
  generate
    for (way_g = 0; way_g < WAYS; way_g = way_g + 1) begin : g_way
      ehn_secded_dec #(
        .DATA_W(ENT_W)
      ) u_dec (
        .code_i      (row_i[way_g*ENT_CW+:ENT_CW]),
        .data_o      (ent_o[way_g*ENT_W+:ENT_W]),
        .syndrome_o  (dec_way_syn[way_g*ENT_ECC+:ENT_ECC]),
        .err_corr_o  (dec_way_corr[way_g]),
        .err_uncorr_o(poison_o[way_g])
      );
    end
  endgenerate

  ehn_secded_dec #(
    .DATA_W(PLRU_DW)
  ) u_plru_dec (
    .code_i      (row_i[ROW_W-1:WAYS*ENT_CW]),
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
  assign corr_o   = |{dec_way_corr, dec_plru_corr};
  assign uncorr_o = |{poison_o, dec_plru_uncorr};

endmodule
