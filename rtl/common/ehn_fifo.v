// ehn_fifo: synchronous first-in first-out queue of DEPTH words of WIDTH bits.
// A word written in cycle t is visible at the output in cycle t+1 (no same-cycle bypass).
// in_ready_o is the registered "not full"; a full queue does not take a word even in a cycle
// in which one leaves, so with DEPTH >= 2 the queue sustains one word per cycle in and out
// (DEPTH = 1 runs at half rate). count_o is the registered number of stored words.
// Storage is one register per entry (no reset; datapath) with a one-hot read select, so no
// memory array is inferred; a deep or wide queue belongs in ehn_ram_2p instead.
// Latency: one cycle. Ordering: first in, first out.
// Handshakes: valid/ready on both sides; out_valid_o and out_data_o are held until out_ready_i.

module ehn_fifo #(
  parameter WIDTH = 8,
  parameter DEPTH = 4
) (
  input  wire                       clk,
  input  wire                       rst_n,
  // Write side
  input  wire                       in_valid_i,
  output wire                       in_ready_o,
  input  wire [          WIDTH-1:0] in_data_i,
  // Read side
  output wire                       out_valid_o,
  input  wire                       out_ready_i,
  output wire [          WIDTH-1:0] out_data_o,
  // Occupancy
  output wire [$clog2(DEPTH+1)-1:0] count_o
);

  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer DEPTH_M1 = DEPTH - 1;
  localparam [CNT_W-1:0] CNT_LAST = DEPTH_M1[CNT_W-1:0];  // count before the filling push
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("ehn_fifo: WIDTH must be at least 1");
    end
    if (DEPTH < 1 || DEPTH > 1024) begin : g_bad_depth
      $error("ehn_fifo: DEPTH must be 1 to 1024");
    end
  endgenerate

  // Pointers are one-hot: a write enable per entry and an AND-OR read select with no decoder
  // on the read path. Both rotate by one position per push or pop.
  reg  [DEPTH-1:0] fifo_wr_ptr_q;
  reg  [DEPTH-1:0] fifo_wr_ptr_d;
  reg  [DEPTH-1:0] fifo_rd_ptr_q;
  reg  [DEPTH-1:0] fifo_rd_ptr_d;
  reg  [CNT_W-1:0] fifo_count_q;
  reg  [CNT_W-1:0] fifo_count_d;
  reg              fifo_full_q;
  reg              fifo_full_d;
  reg              fifo_nempty_q;
  reg              fifo_nempty_d;
  wire             fifo_push;
  wire             fifo_pop;

  assign in_ready_o  = !fifo_full_q;
  assign out_valid_o = fifo_nempty_q;
  assign fifo_push   = in_valid_i && !fifo_full_q;
  assign fifo_pop    = out_ready_i && fifo_nempty_q;

  // Pointer rotation.
  generate
    if (DEPTH == 1) begin : g_ptr_one
      always @* begin
        fifo_wr_ptr_d = fifo_wr_ptr_q;
        fifo_rd_ptr_d = fifo_rd_ptr_q;
      end
    end else begin : g_ptr_many
      always @* begin
        fifo_wr_ptr_d = fifo_wr_ptr_q;
        if (fifo_push) begin
          fifo_wr_ptr_d = {fifo_wr_ptr_q[DEPTH-2:0], fifo_wr_ptr_q[DEPTH-1]};
        end
      end

      always @* begin
        fifo_rd_ptr_d = fifo_rd_ptr_q;
        if (fifo_pop) begin
          fifo_rd_ptr_d = {fifo_rd_ptr_q[DEPTH-2:0], fifo_rd_ptr_q[DEPTH-1]};
        end
      end
    end
  endgenerate

  // Occupancy and the registered full and not-empty flags, derived from the current count
  // and the push/pop pair so the flags need no compare on the next count.
  always @* begin
    fifo_count_d  = fifo_count_q;
    fifo_full_d   = fifo_full_q;
    fifo_nempty_d = fifo_nempty_q;
    if (fifo_push && !fifo_pop) begin
      fifo_count_d  = fifo_count_q + 1'b1;
      fifo_full_d   = (fifo_count_q == CNT_LAST);
      fifo_nempty_d = 1'b1;
    end else if (fifo_pop && !fifo_push) begin
      fifo_count_d  = fifo_count_q - 1'b1;
      fifo_full_d   = 1'b0;
      fifo_nempty_d = (fifo_count_q != CNT_ONE);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      fifo_rd_ptr_q <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      fifo_count_q  <= {CNT_W{1'b0}};
      fifo_full_q   <= 1'b0;
      fifo_nempty_q <= 1'b0;
    end else begin
      fifo_wr_ptr_q <= fifo_wr_ptr_d;
      fifo_rd_ptr_q <= fifo_rd_ptr_d;
      fifo_count_q  <= fifo_count_d;
      fifo_full_q   <= fifo_full_d;
      fifo_nempty_q <= fifo_nempty_d;
    end
  end

  // Storage: one datapath register per entry, written when the write pointer selects it.
  // fifo_mem_col holds bit b of every entry, masked by the one-hot read pointer, so each
  // output bit is one OR reduction (a balanced tree of clog2(DEPTH) levels).
  wire [DEPTH-1:0] fifo_mem_col [0:WIDTH-1];
  wire [WIDTH-1:0] fifo_rd_data;

  genvar ent;
  genvar col;
  generate
    for (ent = 0; ent < DEPTH; ent = ent + 1) begin : g_ent
      reg [WIDTH-1:0] data_q;

      always @(posedge clk) begin
        if (fifo_push && fifo_wr_ptr_q[ent]) begin
          data_q <= in_data_i;
        end
      end

      for (col = 0; col < WIDTH; col = col + 1) begin : g_col
        assign fifo_mem_col[col][ent] = data_q[col] & fifo_rd_ptr_q[ent];
      end
    end

    for (col = 0; col < WIDTH; col = col + 1) begin : g_rd
      assign fifo_rd_data[col] = |fifo_mem_col[col];
    end
  endgenerate

  assign out_data_o = fifo_rd_data;
  assign count_o    = fifo_count_q;

endmodule
