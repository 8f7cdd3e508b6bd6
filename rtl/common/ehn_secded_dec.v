// ehn_secded_dec: Hsiao single-error-correcting, double-error-detecting decoder.
// syndrome_o = received check bits XOR check bits recomputed from the received data.
// Zero: no error. Equal to the H column of data bit j: data bit j is flipped back and
// err_corr_o is set. A unit vector: one check bit is wrong, the data is correct as received
// and err_corr_o is set. Any other non-zero syndrome (every double error gives an even-weight
// one, never a column) sets err_uncorr_o and passes the data through uncorrected.
// Depth: the syndrome XOR tree (9 levels at 768 data bits), then an ECC_W-input compare per
// column and the correcting XOR; the error flags are an OR over the column matches, in
// parallel with the correction. Callers register around it.
// Latency: combinational. Handshakes: none.

module ehn_secded_dec (
  code_i,
  data_o,
  syndrome_o,
  err_corr_o,
  err_uncorr_o
);

  parameter DATA_W = 64;  // protected data bits, 8 to 1024

  `include "ehn_secded.vh"

  localparam ECC_W = ehn_secded_ecc_w(DATA_W);
  localparam CODE_W = DATA_W + ECC_W;
  localparam [EHN_SECDED_MAX_R*EHN_SECDED_MAX_K-1:0] H_COLS = ehn_secded_hmatrix(DATA_W);

  // Received code word {check bits, data bits}
  input wire [CODE_W-1:0] code_i;
  // Corrected data and error report
  output wire [DATA_W-1:0] data_o;
  output wire [ECC_W-1:0] syndrome_o;
  output wire err_corr_o;  // one bit was wrong and has been corrected
  output wire err_uncorr_o;  // two or more bits wrong: data_o is not corrected

  generate
    if (DATA_W < EHN_SECDED_MIN_K || DATA_W > EHN_SECDED_MAX_K) begin : g_bad_data_w
      $error("ehn_secded_dec: DATA_W must be 8 to 1024");
    end
  endgenerate

  wire [DATA_W-1:0] dec_data;
  wire [ ECC_W-1:0] dec_check;
  wire [ ECC_W-1:0] dec_syndrome;
  wire [DATA_W-1:0] dec_data_hit;  // bit j: the syndrome is column j (data bit j wrong)
  wire [ ECC_W-1:0] dec_check_hit;  // bit i: the syndrome is unit vector i (check bit i wrong)

  assign dec_data  = code_i[DATA_W-1:0];
  assign dec_check = code_i[CODE_W-1:DATA_W];

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ECC_W; row = row + 1) begin : g_row
      wire [DATA_W-1:0] sel;
      for (col = 0; col < DATA_W; col = col + 1) begin : g_col
        assign sel[col] = dec_data[col] & H_COLS[col*EHN_SECDED_MAX_R+row];
      end
      assign dec_syndrome[row]  = (^sel) ^ dec_check[row];
      assign dec_check_hit[row] = (dec_syndrome == ((1 << row) & ((1 << ECC_W) - 1)));
    end

    for (col = 0; col < DATA_W; col = col + 1) begin : g_hit
      assign dec_data_hit[col] = (dec_syndrome == H_COLS[col*EHN_SECDED_MAX_R+:ECC_W]);
    end
  endgenerate

  assign data_o       = dec_data ^ dec_data_hit;
  assign syndrome_o   = dec_syndrome;
  assign err_corr_o   = |{dec_data_hit, dec_check_hit};
  assign err_uncorr_o = |dec_syndrome && !err_corr_o;

endmodule
