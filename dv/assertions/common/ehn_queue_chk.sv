// ehn_queue_chk: first-in first-out behaviour of a queue of DEPTH words, bound to every
// ehn_fifo (DEPTH) and ehn_skid (DEPTH 2) (ehn_blocks_bind.sv), against a queue kept in the
// checker. Checked: out_valid_o is high exactly when the queue holds a word, out_data_o is the
// oldest word (nothing lost, duplicated or reordered), in_ready_o is high exactly when fewer
// than DEPTH words are held (full throughput while the output drains), and the queue never
// holds more than DEPTH words.
// Cover points: the queue full; a word in and a word out in the same cycle; a write refused.
// Concurrent SVA for simulation (Verilator --assert); with FORMAL defined the same properties
// are immediate assertions in a clocked block, the form that Yosys/sby proves.
// Checks start at the first rising clk that samples rst_n low (chk_rst_seen_q).

module ehn_queue_chk #(
  parameter WIDTH = 8,
  parameter DEPTH = 4
) (
  input wire             clk,
  input wire             rst_n,
  input wire             in_valid_i,
  input wire             in_ready_i,
  input wire [WIDTH-1:0] in_data_i,
  input wire             out_valid_i,
  input wire             out_ready_i,
  input wire [WIDTH-1:0] out_data_i
);

  localparam CW = $clog2(DEPTH + 1) + 1;
  localparam IW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [CW-1:0] CNT_DEPTH = DEPTH[CW-1:0];
  localparam integer DEPTH_M1 = DEPTH - 1;
  localparam [IW-1:0] IDX_LAST = DEPTH_M1[IW-1:0];

  // Set at the first rising clk that samples rst_n low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset.
  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  reg [WIDTH-1:0] chk_mem[0:DEPTH-1];
  reg [CW-1:0] chk_cnt_q;
  reg [IW-1:0] chk_rd_q;
  reg [IW-1:0] chk_wr_q;
  wire chk_push = in_valid_i && in_ready_i;
  wire chk_pop = out_valid_i && out_ready_i;
  wire [   CW-1:0] chk_cnt_d = chk_cnt_q + {{(CW - 1) {1'b0}}, chk_push} -
                               {{(CW - 1) {1'b0}}, chk_pop};
  wire chk_valid_ok = out_valid_i == (chk_cnt_q != {CW{1'b0}});
  wire chk_data_ok = !out_valid_i || (out_data_i == chk_mem[chk_rd_q]);
  wire chk_ready_ok = in_ready_i == (chk_cnt_q < CNT_DEPTH);
  wire chk_bound_ok = chk_cnt_d <= CNT_DEPTH;

  always @(posedge clk) begin
    if (chk_off) begin
      chk_cnt_q <= {CW{1'b0}};
      chk_rd_q  <= {IW{1'b0}};
      chk_wr_q  <= {IW{1'b0}};
    end else begin
      chk_cnt_q <= chk_cnt_d;
      if (chk_pop) begin
        chk_rd_q <= (chk_rd_q == IDX_LAST) ? {IW{1'b0}} : chk_rd_q + 1'b1;
      end
      if (chk_push) begin
        chk_wr_q <= (chk_wr_q == IDX_LAST) ? {IW{1'b0}} : chk_wr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (chk_push) begin
      chk_mem[chk_wr_q] <= in_data_i;
    end
  end

`ifndef FORMAL
  queue_valid :
  assert property (@(posedge clk) disable iff (chk_off) chk_valid_ok)
  else $error("ehn_queue_chk: out_valid disagrees with the words held");

  queue_order :
  assert property (@(posedge clk) disable iff (chk_off) chk_data_ok)
  else $error("ehn_queue_chk: output word is not the oldest word written");

  queue_ready :
  assert property (@(posedge clk) disable iff (chk_off) chk_ready_ok)
  else $error("ehn_queue_chk: in_ready disagrees with the words held");

  queue_bound :
  assert property (@(posedge clk) disable iff (chk_off) chk_bound_ok)
  else $error("ehn_queue_chk: more than DEPTH words held");

  queue_full_cov :
  cover property (@(posedge clk) disable iff (chk_off) chk_cnt_q == CNT_DEPTH);

  queue_in_out_cov :
  cover property (@(posedge clk) disable iff (chk_off) chk_push && chk_pop);

  queue_refused_cov :
  cover property (@(posedge clk) disable iff (chk_off) in_valid_i && !in_ready_i);
`else
  always @(posedge clk) begin
    if (!chk_off) begin
      queue_valid_f : assert (chk_valid_ok);
      queue_order_f : assert (chk_data_ok);
      queue_ready_f : assert (chk_ready_ok);
      queue_bound_f : assert (chk_bound_ok);
    end
  end
`endif

endmodule
