// ehn_ram_1p: one-port synchronous RAM of DEPTH words of WIDTH bits, no write mask.
// Each cycle does at most one access: en_i & we_i writes wdata_i at addr_i; en_i & !we_i
// reads addr_i and rdata_o holds that word in the next cycle. A write does not read: after a
// write cycle, and after any cycle without a read, rdata_o is undefined (the array and the
// macro models keep the last read word, but a caller must not rely on that).
// Arrays of at most MAX_FLOP_BITS bits are flops (no reset; datapath). Larger arrays are tiled
// from ASAP7 fakeram macros in width and depth: the macro kind with the least footprint
// (LEF size plus the flow's 2 um placement halo on each side, summed over the tiles) is chosen
// at elaboration, and the fewest tiles wins a tie. Depth tiles are selected by the high
// address bits; the read select is registered with the read and picks the tile's output.
// Latency: one cycle from a read to rdata_o. Handshakes: none (always ready).

module ehn_ram_1p #(
  parameter DEPTH         = 256,
  parameter WIDTH         = 32,
  // Largest array kept as flops: the project's rule is 2,048 bits; a caller may pass up to
  // 4,096 (the flow's limit). Larger arrays are tiled from macros.
  parameter MAX_FLOP_BITS = 2048
) (
  input  wire                     clk,
  // Access port
  input  wire                     en_i,
  input  wire                     we_i,
  input  wire [$clog2(DEPTH)-1:0] addr_i,
  input  wire [        WIDTH-1:0] wdata_i,
  output wire [        WIDTH-1:0] rdata_o
);

  localparam ADDR_W = $clog2(DEPTH);

  // ASAP7 one-port macros: words, bits and footprint in 0.01 um^2 units of 0.1 um sides,
  // (LEF width + 4 um) x (LEF height + 4 um), rounded up to 0.1 um.
  localparam N_MACRO = 15;

  function integer macro_words;
    input integer idx;
    begin
      case (idx)
        0:       macro_words = 64;  // fakeram7_64x21
        1:       macro_words = 64;  // fakeram7_64x25
        2:       macro_words = 64;  // fakeram7_64x28
        3:       macro_words = 64;  // fakeram7_64x256
        4:       macro_words = 128;  // fakeram7_128x64
        5:       macro_words = 256;  // fakeram7_256x32
        6:       macro_words = 256;  // fakeram7_256x34
        7:       macro_words = 256;  // fakeram7_256x256
        8:       macro_words = 2048;  // fakeram7_2048x39
        9:       macro_words = 32;  // fakeram_32x46
        10:      macro_words = 64;  // fakeram_64x20
        11:      macro_words = 64;  // fakeram_64x22
        12:      macro_words = 256;  // fakeram_256x64
        13:      macro_words = 256;  // fakeram_256x128
        default: macro_words = 512;  // fakeram_512x8
      endcase
    end
  endfunction

  function integer macro_bits;
    input integer idx;
    begin
      case (idx)
        0:       macro_bits = 21;
        1:       macro_bits = 25;
        2:       macro_bits = 28;
        3:       macro_bits = 256;
        4:       macro_bits = 64;
        5:       macro_bits = 32;
        6:       macro_bits = 34;
        7:       macro_bits = 256;
        8:       macro_bits = 39;
        9:       macro_bits = 46;
        10:      macro_bits = 20;
        11:      macro_bits = 22;
        12:      macro_bits = 64;
        13:      macro_bits = 128;
        default: macro_bits = 8;
      endcase
    end
  endfunction

  function integer macro_footprint;
    input integer idx;
    begin
      case (idx)
        0:       macro_footprint = 96 * 152;  // 5.51 x 11.2
        1:       macro_footprint = 172 * 100;  // 13.11 x 6.0
        2:       macro_footprint = 187 * 100;  // 14.63 x 6.0
        3:       macro_footprint = 373 * 508;  // 33.25 x 46.8
        4:       macro_footprint = 208 * 256;  // 16.72 x 21.6
        5:       macro_footprint = 124 * 460;  // 8.36 x 42.0
        6:       macro_footprint = 130 * 460;  // 8.93 x 42.0
        7:       macro_footprint = 373 * 880;  // 33.25 x 84.0
        8:       macro_footprint = 244 * 1706;  // 20.33 x 166.6
        9:       macro_footprint = 101 * 152;  // 6.08 x 11.2
        10:      macro_footprint = 94 * 152;  // 5.32 x 11.2
        11:      macro_footprint = 99 * 152;  // 5.89 x 11.2
        12:      macro_footprint = 208 * 460;  // 16.72 x 42.0
        13:      macro_footprint = 208 * 880;  // 16.72 x 84.0
        default: macro_footprint = 82 * 460;  // 4.18 x 42.0
      endcase
    end
  endfunction

  `include "ehn_ram_macro_sel.vh"

  generate
    if (DEPTH < 2 || DEPTH > 65536) begin : g_bad_depth
      $error("ehn_ram_1p: DEPTH must be 2 to 65536");
    end
    if (WIDTH < 1 || WIDTH > 4096) begin : g_bad_width
      $error("ehn_ram_1p: WIDTH must be 1 to 4096");
    end
    if (MAX_FLOP_BITS < 1 || MAX_FLOP_BITS > 4096) begin : g_bad_max_flop_bits
      $error("ehn_ram_1p: MAX_FLOP_BITS must be 1 to 4096");
    end
  endgenerate

  wire ram_rd = en_i && !we_i;

  generate
    if (USE_MACRO == 0) begin : g_flops
      // Behavioural array: no reset, written and read on the clock edge.
      reg  [WIDTH-1:0] mem_q                 [0:DEPTH-1];
      reg  [WIDTH-1:0] rdata_q;
      wire             ram_wr = en_i && we_i;

      always @(posedge clk) begin
        if (ram_wr) begin
          mem_q[addr_i] <= wdata_i;
        end
      end

      always @(posedge clk) begin
        if (ram_rd) begin
          rdata_q <= mem_q[addr_i];
        end
      end

      assign rdata_o = rdata_q;
    end else begin : g_macro
      // ROWS x COLS tiles of one macro kind. The write data is padded with zeros to whole
      // macros; the padding bits of the read data are dropped.
      wire [     PAD_WIDTH-1:0] wdata_pad;
      wire [ROWS*PAD_WIDTH-1:0] rdata_row;
      wire [      M_ADDR_W-1:0] addr_low;
      wire [         ROW_W-1:0] addr_row;
      reg  [          ROWS-1:0] rd_row_q;
      wire [          ROWS-1:0] row_hit;
      wire [     PAD_WIDTH-1:0] rdata_pad;

      // An array shallower than the macro uses its low words (address zero-extended).
      if (ADDR_W >= M_ADDR_W) begin : g_addr_low
        assign addr_low = addr_i[M_ADDR_W-1:0];
      end else begin : g_addr_pad
        assign addr_low = {{(M_ADDR_W - ADDR_W) {1'b0}}, addr_i};
      end

      if (PAD_WIDTH > WIDTH) begin : g_pad
        wire unused_rdata_pad = ^rdata_pad[PAD_WIDTH-1:WIDTH];
        assign wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata_i};
      end else begin : g_no_pad
        assign wdata_pad = wdata_i;
      end

      if (ROWS > 1) begin : g_row_addr
        assign addr_row = addr_i[ADDR_W-1:M_ADDR_W];
      end else begin : g_one_row
        assign addr_row = 1'b0;
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        assign row_hit[row] = (addr_row == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          ehn_asap7_ram_1p_tile #(
            .MACRO (MACRO),
            .ADDR_W(M_ADDR_W),
            .BITS  (M_BITS)
          ) u_tile (
            .clk    (clk),
            .ce_i   (en_i && row_hit[row]),
            .we_i   (we_i),
            .addr_i (addr_low),
            .wdata_i(wdata_pad[col*M_BITS+:M_BITS]),
            .rdata_o(rdata_row[row*PAD_WIDTH+col*M_BITS+:M_BITS])
          );
        end
      end

      // Registered one-hot read row: set with a read, so it points at the tile whose output
      // holds the word in the next cycle.
      always @(posedge clk) begin
        if (ram_rd) begin
          rd_row_q <= row_hit;
        end
      end

      // Read select: per bit, an OR over the rows masked by the one-hot read row.
      genvar bit_g;
      for (bit_g = 0; bit_g < PAD_WIDTH; bit_g = bit_g + 1) begin : g_rd_bit
        wire [ROWS-1:0] rows_bit;
        for (row = 0; row < ROWS; row = row + 1) begin : g_rd_row
          assign rows_bit[row] = rdata_row[row*PAD_WIDTH+bit_g] & rd_row_q[row];
        end
        assign rdata_pad[bit_g] = |rows_bit;
      end

      assign rdata_o = rdata_pad[WIDTH-1:0];
    end
  endgenerate

endmodule
