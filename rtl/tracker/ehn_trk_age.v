// ehn_trk_age: age matrix of the tracker entries.
// One flop per unordered pair of entries (DEPTH*(DEPTH-1)/2: 120 for 16 entries, 8128 for
// 128) records which of the two was allocated first. An allocation makes the new entry
// younger than every other entry by rewriting the DEPTH-1 pair bits it takes part in; a free
// changes nothing. A pair bit is read only while both of its entries are valid, and the later
// of the two allocations wrote it, so the flops need no reset and no initial value.
// older_o gives, for every entry i, the set of entries older than i (row i); an oldest-first
// selector (ehn_trk_sel) reduces a request vector against these rows in one shallow stage.
// The allocation is registered first (one flop per entry of decoded write enable), so the
// matrix's DEPTH*(DEPTH-1)/2 write enables load a register, not the tracker's allocation
// decision. An entry allocated in cycle t cannot request any selector before t+2 (its first
// request flag is set at the end of its T2, t+1), so its row and column are not read before
// they are written.
// Latency: an allocation in cycle t is visible in older_o from cycle t+2.
// Handshakes: none; alloc_i is a single-cycle strobe.

module ehn_trk_age (
  clk,
  rst_n,
  alloc_i,
  alloc_idx_i,
  older_o
);

  parameter DEPTH = 16;  // entries, power of 2

  localparam IDX_W = $clog2(DEPTH);

  input wire clk;
  input wire rst_n;
  // Allocation (tracker T1)
  input wire alloc_i;  // an entry is allocated this cycle
  input wire [IDX_W-1:0] alloc_idx_i;  // the allocated entry
  // Age order: bit [i*DEPTH+j] is set when entry j is older than entry i
  output wire [DEPTH*DEPTH-1:0] older_o;

  wire [DEPTH-1:0] age_alloc_dec;
  reg  [DEPTH-1:0] age_alloc_vec;  // allocation of the previous cycle, one-hot or zero

  ehn_trk_dec #(
    .DEPTH(DEPTH)
  ) u_alloc_dec (
    .en_i (alloc_i),
    .idx_i(alloc_idx_i),
    .oh_o (age_alloc_dec)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_alloc_vec <= {DEPTH{1'b0}};
    end else begin
      age_alloc_vec <= age_alloc_dec;
    end
  end

  genvar row_g;
  genvar col_g;
  generate
    for (row_g = 0; row_g < DEPTH; row_g = row_g + 1) begin : g_row
      // An entry is never older than itself.
      assign older_o[row_g*DEPTH+row_g] = 1'b0;
      for (col_g = row_g + 1; col_g < DEPTH; col_g = col_g + 1) begin : g_col
        reg  pair_q;  // entry row_g was allocated before entry col_g
        wire pair_we;
        wire pair_d;
        assign pair_we = age_alloc_vec[row_g] | age_alloc_vec[col_g];
        // Allocating col_g makes row_g older; allocating row_g makes it the younger one.
        assign pair_d  = age_alloc_vec[col_g];
        always @(posedge clk) begin
          if (pair_we) begin
            pair_q <= pair_d;
          end
        end
        assign older_o[col_g*DEPTH+row_g] = pair_q;
        assign older_o[row_g*DEPTH+col_g] = ~pair_q;
      end
    end
  endgenerate

endmodule
