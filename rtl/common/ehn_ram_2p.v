// ehn_ram_2p: synchronous RAM of DEPTH words of WIDTH bits with one read and one write port.
// rd_en_i reads rd_addr_i and rd_data_o holds that word in the next cycle (undefined after a
// cycle without a read). wr_en_i writes wr_data_i at wr_addr_i. A read of the address written
// in the same cycle returns undefined data: the caller bypasses the write data.
// Arrays of at most MAX_FLOP_BITS bits are flops (no reset; datapath). Larger arrays are tiled
// from ASAP7 fakeregfile macros (1R1W) in width and depth: the macro kind with the least
// footprint (LEF size plus the flow's 2 um placement halo on each side, summed over the
// tiles) is chosen at elaboration, and the fewest tiles wins a tie. Depth tiles are selected
// by the high address bits; the read row is registered with the read and picks the output.
// Latency: one cycle from a read to rd_data_o. Handshakes: none (always ready).

module ehn_ram_2p #(
  parameter DEPTH         = 128,
  parameter WIDTH         = 64,
  // Largest array kept as flops: the project's rule is 2,048 bits; a caller may pass up to
  // 4,096 (the flow's limit). Larger arrays are tiled from macros.
  parameter MAX_FLOP_BITS = 2048
) (
  input  wire                     clk,
  // Read port
  input  wire                     rd_en_i,
  input  wire [$clog2(DEPTH)-1:0] rd_addr_i,
  output wire [        WIDTH-1:0] rd_data_o,
  // Write port
  input  wire                     wr_en_i,
  input  wire [$clog2(DEPTH)-1:0] wr_addr_i,
  input  wire [        WIDTH-1:0] wr_data_i
);

  localparam ADDR_W = $clog2(DEPTH);

  // ASAP7 1R1W macros: words, bits and footprint in 0.01 um^2 units of 0.1 um sides,
  // (LEF width + 4 um) x (LEF height + 4 um), rounded up to 0.1 um.
  localparam N_MACRO = 3;

  function integer macro_words;
    input integer idx;
    begin
      case (idx)
        0:       macro_words = 32;  // fakeregfile_32x46
        1:       macro_words = 64;  // fakeregfile_64x64
        default: macro_words = 128;  // fakeregfile_128x64
      endcase
    end
  endfunction

  function integer macro_bits;
    input integer idx;
    begin
      case (idx)
        0:       macro_bits = 46;
        1:       macro_bits = 64;
        default: macro_bits = 64;
      endcase
    end
  endfunction

  function integer macro_footprint;
    input integer idx;
    begin
      case (idx)
        0:       macro_footprint = 101 * 208;  // 6.08 x 16.8
        1:       macro_footprint = 124 * 320;  // 8.36 x 28.0
        default: macro_footprint = 124 * 376;  // 8.36 x 33.6
      endcase
    end
  endfunction

  `include "ehn_ram_macro_sel.vh"

  generate
    if (DEPTH < 2 || DEPTH > 65536) begin : g_bad_depth
      $error("ehn_ram_2p: DEPTH must be 2 to 65536");
    end
    if (WIDTH < 1 || WIDTH > 4096) begin : g_bad_width
      $error("ehn_ram_2p: WIDTH must be 1 to 4096");
    end
    if (MAX_FLOP_BITS < 1 || MAX_FLOP_BITS > 4096) begin : g_bad_max_flop_bits
      $error("ehn_ram_2p: MAX_FLOP_BITS must be 1 to 4096");
    end
  endgenerate

  generate
    if (USE_MACRO == 0) begin : g_flops
      // Behavioural array: no reset, written and read on the clock edge.
      reg [WIDTH-1:0] mem_q     [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en_i) begin
          mem_q[wr_addr_i] <= wr_data_i;
        end
      end

      always @(posedge clk) begin
        if (rd_en_i) begin
          rd_data_q <= mem_q[rd_addr_i];
        end
      end

      assign rd_data_o = rd_data_q;
    end else begin : g_macro
      // ROWS x COLS tiles of one macro kind. The write data is padded with zeros to whole
      // macros; the padding bits of the read data are dropped.
      wire [     PAD_WIDTH-1:0] wr_data_pad;
      wire [ROWS*PAD_WIDTH-1:0] rd_data_row;
      wire [     PAD_WIDTH-1:0] rd_data_pad;
      wire [      M_ADDR_W-1:0] rd_addr_low;
      wire [      M_ADDR_W-1:0] wr_addr_low;
      wire [         ROW_W-1:0] rd_addr_row;
      wire [         ROW_W-1:0] wr_addr_row;
      wire [          ROWS-1:0] rd_row_hit;
      wire [          ROWS-1:0] wr_row_hit;
      reg  [          ROWS-1:0] rd_row_q;

      // An array shallower than the macro uses its low words (address zero-extended).
      if (ADDR_W >= M_ADDR_W) begin : g_addr_low
        assign rd_addr_low = rd_addr_i[M_ADDR_W-1:0];
        assign wr_addr_low = wr_addr_i[M_ADDR_W-1:0];
      end else begin : g_addr_pad
        assign rd_addr_low = {{(M_ADDR_W - ADDR_W) {1'b0}}, rd_addr_i};
        assign wr_addr_low = {{(M_ADDR_W - ADDR_W) {1'b0}}, wr_addr_i};
      end

      if (ROWS > 1) begin : g_row_addr
        assign rd_addr_row = rd_addr_i[ADDR_W-1:M_ADDR_W];
        assign wr_addr_row = wr_addr_i[ADDR_W-1:M_ADDR_W];
      end else begin : g_one_row
        assign rd_addr_row = 1'b0;
        assign wr_addr_row = 1'b0;
      end

      if (PAD_WIDTH > WIDTH) begin : g_pad
        wire unused_rd_data_pad = ^rd_data_pad[PAD_WIDTH-1:WIDTH];
        assign wr_data_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_data_i};
      end else begin : g_no_pad
        assign wr_data_pad = wr_data_i;
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        assign rd_row_hit[row] = (rd_addr_row == row);
        assign wr_row_hit[row] = (wr_addr_row == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          ehn_asap7_ram_2p_tile #(
            .MACRO (MACRO),
            .ADDR_W(M_ADDR_W),
            .BITS  (M_BITS)
          ) u_tile (
            .clk      (clk),
            .rd_en_i  (rd_en_i && rd_row_hit[row]),
            .rd_addr_i(rd_addr_low),
            .rd_data_o(rd_data_row[row*PAD_WIDTH+col*M_BITS+:M_BITS]),
            .wr_en_i  (wr_en_i && wr_row_hit[row]),
            .wr_addr_i(wr_addr_low),
            .wr_data_i(wr_data_pad[col*M_BITS+:M_BITS])
          );
        end
      end

      // Registered one-hot read row: set with a read, so it points at the tile whose output
      // holds the word in the next cycle.
      always @(posedge clk) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row_hit;
        end
      end

      // Read select: per bit, an OR over the rows masked by the one-hot read row.
      genvar bit_g;
      for (bit_g = 0; bit_g < PAD_WIDTH; bit_g = bit_g + 1) begin : g_rd_bit
        wire [ROWS-1:0] rows_bit;
        for (row = 0; row < ROWS; row = row + 1) begin : g_rd_row
          assign rows_bit[row] = rd_data_row[row*PAD_WIDTH+bit_g] & rd_row_q[row];
        end
        assign rd_data_pad[bit_g] = |rows_bit;
      end

      assign rd_data_o = rd_data_pad[WIDTH-1:0];
    end
  endgenerate

endmodule
