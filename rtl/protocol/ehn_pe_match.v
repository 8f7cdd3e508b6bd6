// ehn_pe_match: rule match of the protocol engine. The key is compared with every row of the
// constant table of ehn_pe_rules.vh ((key ^ KEY) & MASK == 0) in parallel; row r is the first
// match when it matches and no earlier row whose cube intersects its own matches (that set of
// earlier rows is a constant computed at elaboration; a disjoint row never matches together
// with row r, so it needs no priority term). The first-match vector is one-hot or zero, so
// each action bit is one reduction OR over the rows whose table bit is 1.
// act_o: the action word of the first matching row, all zero when none matches (any_o low).
// Depth: a PE_KEY_W-bit masked compare, the priority AND over the intersecting rows and one
// OR per action bit over the rows. Latency: combinational. Handshakes: none.

module ehn_pe_match (
  key_i,
  act_o,
  any_o
);

  `include "ehn_defs.vh"
  `include "ehn_pe_rules.vh"

  // Key of the result, action of the first matching row
  input wire [PE_KEY_W-1:0] key_i;
  output wire [PE_ACT_W-1:0] act_o;
  output wire any_o;  // some row matches

  // -------------------------------------------------------------------------
  // Constant functions over the table (elaboration only)
  // -------------------------------------------------------------------------
  // Earlier rows whose key/mask cube intersects the cube of row `row`. Only these can take
  // priority over it; a row disjoint from row `row` never matches together with it, so the
  // priority select needs no term for it.
  function [PE_ROWS-1:0] pe_prior_rows;
    input integer row;
    integer                j;
    reg     [PE_KEY_W-1:0] key_r;
    reg     [PE_KEY_W-1:0] mask_r;
    reg     [PE_KEY_W-1:0] key_j;
    reg     [PE_KEY_W-1:0] mask_j;
    begin
      pe_prior_rows = {PE_ROWS{1'b0}};
      key_r         = PE_ROW_KEY[row*PE_KEY_W+:PE_KEY_W];
      mask_r        = PE_ROW_MASK[row*PE_KEY_W+:PE_KEY_W];
      for (j = 0; j < row; j = j + 1) begin
        key_j  = PE_ROW_KEY[j*PE_KEY_W+:PE_KEY_W];
        mask_j = PE_ROW_MASK[j*PE_KEY_W+:PE_KEY_W];
        if (((key_r ^ key_j) & mask_r & mask_j) == {PE_KEY_W{1'b0}}) begin
          pe_prior_rows[j] = 1'b1;
        end
      end
    end
  endfunction

  // Bit `abit` of every row's action word, as a vector over rows.
  function [PE_ROWS-1:0] pe_act_column;
    input integer abit;
    integer r;
    begin
      pe_act_column = {PE_ROWS{1'b0}};
      for (r = 0; r < PE_ROWS; r = r + 1) begin
        pe_act_column[r] = PE_ROW_ACT[r*PE_ACT_W+abit];
      end
    end
  endfunction

  wire [PE_ROWS-1:0] pm_match;
  wire [PE_ROWS-1:0] pm_first;

  genvar row;
  genvar abit;
  generate
    for (row = 0; row < PE_ROWS; row = row + 1) begin : g_row
      localparam [PE_KEY_W-1:0] ROW_KEY = PE_ROW_KEY[row*PE_KEY_W+:PE_KEY_W];
      localparam [PE_KEY_W-1:0] ROW_MASK = PE_ROW_MASK[row*PE_KEY_W+:PE_KEY_W];
      localparam [PE_ROWS-1:0] PRIOR = pe_prior_rows(row);
      assign pm_match[row] = ((key_i ^ ROW_KEY) & ROW_MASK) == {PE_KEY_W{1'b0}};
      assign pm_first[row] = pm_match[row] & ~|(pm_match & PRIOR);
    end
    for (abit = 0; abit < PE_ACT_W; abit = abit + 1) begin : g_act
      localparam [PE_ROWS-1:0] COLUMN = pe_act_column(abit);
      assign act_o[abit] = |(pm_first & COLUMN);
    end
  endgenerate

  assign any_o = |pm_match;

endmodule
