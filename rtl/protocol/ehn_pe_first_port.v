// ehn_pe_first_port: the lowest port of a port vector, as a one-hot vector and as a port index
// (CCP_PORT_W bits, zero-extended). Used by the directory-error recovery for the next port to
// recall. A zero vector gives a zero one-hot and index 0.
// Depth: ehn_first_one (clog2(N_CCP) OR levels and an AND) and ehn_onehot_enc (an OR tree of
// clog2(N_CCP) levels per index bit). Latency: combinational. Handshakes: none.

module ehn_pe_first_port #(
  parameter N_CCP = 8  // ports, 1 to 16
) (
  input  wire [N_CCP-1:0] vec_i,    // ports
  output wire [N_CCP-1:0] first_o,  // one-hot lowest port of vec_i
  output wire [      3:0] idx_o     // its index (CCP_PORT_W bits)
);

  `include "ehn_defs.vh"

  localparam IDX_W = (N_CCP > 1) ? $clog2(N_CCP) : 1;

  generate
    if (N_CCP < 1 || N_CCP > 16 || CCP_PORT_W != 4) begin : g_bad_n_ccp
      $error("ehn_pe_first_port: N_CCP must be 1 to 16 and CCP_PORT_W 4");
    end
  endgenerate

  // Only the one-hot lowest port is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N_CCP-1:0] fp_above;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IDX_W-1:0] fp_idx;

  ehn_first_one #(
    .N(N_CCP)
  ) u_first (
    .vec_i  (vec_i),
    .first_o(first_o),
    .above_o(fp_above)
  );

  ehn_onehot_enc #(
    .N(N_CCP)
  ) u_enc (
    .onehot_i(first_o),
    .idx_o   (fp_idx)
  );

  generate
    if (IDX_W < 4) begin : g_pad
      assign idx_o = {{(4 - IDX_W) {1'b0}}, fp_idx};
    end else begin : g_nopad
      assign idx_o = fp_idx;
    end
  endgenerate

endmodule
