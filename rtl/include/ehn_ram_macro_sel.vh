// ehn_ram_macro_sel.vh: macro choice and tiling shared by ehn_ram_1p and ehn_ram_2p.
// Included inside the wrapper's body after the wrapper defines DEPTH, WIDTH, MAX_FLOP_BITS,
// N_MACRO and the constant functions macro_words(idx), macro_bits(idx) and
// macro_footprint(idx) of its own macro table; declares ceil_div, best_macro and the tiling
// localparams (USE_MACRO, MACRO, M_WORDS, M_BITS, M_ADDR_W, ROWS, COLS, ROW_W, PAD_WIDTH).
// No include guard: each wrapper gets its own copy.

function integer ceil_div;
  input integer num;
  input integer den;
  begin
    ceil_div = (num + den - 1) / den;
  end
endfunction

// Macro kind with the least total footprint; a tie goes to the fewer tiles.
function integer best_macro;
  input integer words;
  input integer bits;
  integer idx;
  integer tiles;
  integer cost;
  integer best_cost;
  integer best_tiles;
  begin
    best_macro = 0;
    best_cost  = 0;
    best_tiles = 0;
    for (idx = 0; idx < N_MACRO; idx = idx + 1) begin
      tiles = ceil_div(words, macro_words(idx)) * ceil_div(bits, macro_bits(idx));
      cost  = tiles * macro_footprint(idx);
      if (idx == 0 || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best_macro = idx;
        best_cost  = cost;
        best_tiles = tiles;
      end
    end
  end
endfunction

localparam USE_MACRO = (DEPTH * WIDTH > MAX_FLOP_BITS) ? 1 : 0;
localparam MACRO = best_macro(DEPTH, WIDTH);
localparam M_WORDS = macro_words(MACRO);
localparam M_BITS = macro_bits(MACRO);
localparam M_ADDR_W = $clog2(M_WORDS);
localparam ROWS = ceil_div(DEPTH, M_WORDS);
localparam COLS = ceil_div(WIDTH, M_BITS);
localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
localparam PAD_WIDTH = COLS * M_BITS;
