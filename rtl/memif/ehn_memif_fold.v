// ehn_memif_fold: the memory port of a line, an XOR fold of the line address in MEM_SEL_W-bit
// groups (doc/units/memory_interface.rst, Address interleave): with N_MEM = 1 the port is 0;
// otherwise the XOR of every MEM_SEL_W-bit group of line_i, the last group zero-extended.
// port_o is the port number, port_oh_o the same port one-hot. Used by the memory interface for
// its writes and by the source of its per-port read inputs.
// Latency: combinational (about five XOR levels for 34 line bits). Handshakes: none.

module ehn_memif_fold (
  line_i,
  port_o,
  port_oh_o
);

  parameter N_MEM = 2;  // memory ports, 1, 2 or 4
  parameter LINE_W = 34;  // line address bits

  localparam MEM_SEL_W = $clog2(N_MEM);
  localparam PSEL_W = (N_MEM > 1) ? MEM_SEL_W : 1;
  localparam FOLD_GROUPS = (LINE_W + PSEL_W - 1) / PSEL_W;
  localparam FOLD_W = FOLD_GROUPS * PSEL_W;

  // Line address
  input wire [LINE_W-1:0] line_i;
  // Memory port of the line: binary and one-hot
  output wire [PSEL_W-1:0] port_o;
  output wire [N_MEM-1:0] port_oh_o;

  generate
    if (N_MEM != 1 && N_MEM != 2 && N_MEM != 4) begin : g_bad_n_mem
      $error("ehn_memif_fold: N_MEM must be 1, 2 or 4");
    end
    if (LINE_W < 2) begin : g_bad_line_w
      $error("ehn_memif_fold: LINE_W must be at least 2");
    end
  endgenerate

  wire [FOLD_W-1:0] fold_padded;

  generate
    if (FOLD_W > LINE_W) begin : g_pad
      assign fold_padded = {{(FOLD_W - LINE_W) {1'b0}}, line_i};
    end else begin : g_no_pad
      assign fold_padded = line_i;
    end
  endgenerate

  // Port bit b: the XOR reduction (a tree) of bit b of every group.
  genvar grp;
  genvar pbit;
  genvar port;
  generate
    if (N_MEM > 1) begin : g_fold
      for (pbit = 0; pbit < PSEL_W; pbit = pbit + 1) begin : g_bit
        wire [FOLD_GROUPS-1:0] col;
        for (grp = 0; grp < FOLD_GROUPS; grp = grp + 1) begin : g_grp
          assign col[grp] = fold_padded[grp*PSEL_W+pbit];
        end
        assign port_o[pbit] = ^col;
      end
      for (port = 0; port < N_MEM; port = port + 1) begin : g_oh
        assign port_oh_o[port] = (port_o == port);
      end
    end else begin : g_one
      wire fold_unused = ^fold_padded;
      assign port_o    = 1'b0;
      assign port_oh_o = 1'b1;
    end
  endgenerate

endmodule
