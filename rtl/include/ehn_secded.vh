// ehn_secded.vh: constant functions of the Hsiao SECDED code used by ehn_secded_enc and
// ehn_secded_dec, and by every module that sizes an array for a protected word.
// Included inside a module body; it declares localparams and functions only and has no
// include guard, so every module that includes it gets its own copy.
// Code word layout: {check bits, data bits}, data in the low DATA_W bits.
// The parity-check matrix H has one column per data bit, each a distinct odd-weight vector of
// weight 3 or more over the check bits (all weight-3 vectors first, then weight 5, ...,
// each weight class in increasing numeric order); the check bits have the unit columns.

localparam EHN_SECDED_MIN_K = 8;  // smallest protected data width
localparam EHN_SECDED_MAX_K = 1024;  // largest protected data width
localparam EHN_SECDED_MAX_R = 12;  // check bits needed for EHN_SECDED_MAX_K

// Check bits for k data bits: the smallest r with at least k odd-weight columns of weight
// 3 or more, that is 2^(r-1) - r >= k (k = 64 gives 8, k = 1024 gives 12).
function integer ehn_secded_ecc_w;
  input integer k;
  integer r;
  begin
    ehn_secded_ecc_w = 0;
    for (r = EHN_SECDED_MAX_R; r >= 4; r = r - 1) begin
      if (((1 << (r - 1)) - r) >= k) begin
        ehn_secded_ecc_w = r;
      end
    end
  end
endfunction

// Number of set bits of a check-bit column.
function integer ehn_secded_popcount;
  input [EHN_SECDED_MAX_R-1:0] vec;
  integer b;
  begin
    ehn_secded_popcount = 0;
    for (b = 0; b < EHN_SECDED_MAX_R; b = b + 1) begin
      ehn_secded_popcount = ehn_secded_popcount + vec[b];
    end
  end
endfunction

// The data columns of H for k data bits, packed EHN_SECDED_MAX_R bits per column: column j
// is bits [j*EHN_SECDED_MAX_R +: EHN_SECDED_MAX_R], of which the low ehn_secded_ecc_w(k)
// bits are used.
function [EHN_SECDED_MAX_R*EHN_SECDED_MAX_K-1:0] ehn_secded_hmatrix;
  input integer k;
  integer                        r;
  integer                        w;
  integer                        v;
  integer                        col;
  reg     [EHN_SECDED_MAX_R-1:0] vec;
  begin
    r   = ehn_secded_ecc_w(k);
    col = 0;
    for (v = 0; v < EHN_SECDED_MAX_K; v = v + 1) begin
      ehn_secded_hmatrix[v*EHN_SECDED_MAX_R+:EHN_SECDED_MAX_R] = {EHN_SECDED_MAX_R{1'b0}};
    end
    for (w = 3; w <= r; w = w + 2) begin
      for (v = 0; v < (1 << r); v = v + 1) begin
        vec = v[EHN_SECDED_MAX_R-1:0];
        if (col < k && ehn_secded_popcount(vec) == w) begin
          ehn_secded_hmatrix[col*EHN_SECDED_MAX_R+:EHN_SECDED_MAX_R] = vec;
          col                                                        = col + 1;
        end
      end
    end
  end
endfunction
