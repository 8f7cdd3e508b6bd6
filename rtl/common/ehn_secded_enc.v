// ehn_secded_enc: Hsiao single-error-correcting, double-error-detecting encoder.
// code_o = {check bits, data_i}; check bit i is the XOR of the data bits whose H column has
// bit i set (H from ehn_secded_hmatrix in ehn_secded.vh). Each check bit is one balanced XOR
// tree over about 3*DATA_W/ECC_W inputs: 7 levels for 64 data bits, 9 for 768.
// ECC_W = ehn_secded_ecc_w(DATA_W): 5 for 8 data bits, 8 for 64, 11 for 768, 12 for 1024.
// Latency: combinational; callers register its inputs or outputs. Handshakes: none.

module ehn_secded_enc (
  data_i,
  code_o
);

  parameter DATA_W = 64;  // protected data bits, 8 to 1024

  `include "ehn_secded.vh"

  localparam ECC_W = ehn_secded_ecc_w(DATA_W);
  localparam CODE_W = DATA_W + ECC_W;
  localparam [EHN_SECDED_MAX_R*EHN_SECDED_MAX_K-1:0] H_COLS = ehn_secded_hmatrix(DATA_W);

  // Data in, code word out
  input wire [DATA_W-1:0] data_i;
  output wire [CODE_W-1:0] code_o;

  generate
    if (DATA_W < EHN_SECDED_MIN_K || DATA_W > EHN_SECDED_MAX_K) begin : g_bad_data_w
      $error("ehn_secded_enc: DATA_W must be 8 to 1024");
    end
  endgenerate

  wire [ECC_W-1:0] enc_check;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ECC_W; row = row + 1) begin : g_row
      wire [DATA_W-1:0] sel;
      for (col = 0; col < DATA_W; col = col + 1) begin : g_col
        // H is constant: each term is either the data bit or zero.
        assign sel[col] = data_i[col] & H_COLS[col*EHN_SECDED_MAX_R+row];
      end
      assign enc_check[row] = ^sel;
    end
  endgenerate

  assign code_o = {enc_check, data_i};

endmodule
