// ehn_fifo_chk: occupancy properties of ehn_fifo, bound to every instance
// (ehn_common_bind.sv). Checked: no write accepted when full, no read offered when empty,
// count at most DEPTH, the ready and valid flags agree with the count, and the count moves by
// exactly the writes minus the reads of the previous cycle.
// Concurrent SVA for simulation (Verilator --assert); with FORMAL defined the same properties
// are immediate assertions in a clocked block, the form that Yosys/sby proves.
// Checks start at the first rising clk that samples rst_n low (chk_rst_seen_q): before it,
// under random initial state, rst_n and the cell's registers hold arbitrary values.

module ehn_fifo_chk #(
  parameter DEPTH = 4,
  parameter CNT_W = 3
) (
  input wire             clk,
  input wire             rst_n,
  input wire             in_valid_i,
  input wire             in_ready_i,
  input wire             out_valid_i,
  input wire             out_ready_i,
  input wire [CNT_W-1:0] count_i
);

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

  wire chk_push = in_valid_i && in_ready_i;
  wire chk_pop = out_valid_i && out_ready_i;
  wire [CNT_W+1:0] chk_count_next = {2'b00, count_i} + {{(CNT_W + 1){1'b0}}, chk_push}
                                    - {{(CNT_W + 1){1'b0}}, chk_pop};

`ifndef FORMAL
  fifo_no_write_full :
  assert property (@(posedge clk) disable iff (chk_off) chk_push |-> (count_i < DEPTH))
  else $error("ehn_fifo_chk: write accepted while full");

  fifo_no_read_empty :
  assert property (@(posedge clk) disable iff (chk_off) out_valid_i |-> (count_i != 0))
  else $error("ehn_fifo_chk: read offered while empty");

  fifo_count_max :
  assert property (@(posedge clk) disable iff (chk_off) count_i <= DEPTH)
  else $error("ehn_fifo_chk: count above DEPTH");

  fifo_flags :
  assert property (@(posedge clk) disable iff (chk_off)
    (in_ready_i == (count_i != DEPTH)) && (out_valid_i == (count_i != 0)))
  else $error("ehn_fifo_chk: ready or valid disagrees with count");

  fifo_count_step :
  assert property (@(posedge clk) disable iff (chk_off) 1'b1 |=> ({2'b00, count_i} == $past(
      chk_count_next
  )))
  else $error("ehn_fifo_chk: count does not follow writes and reads");
`else
  reg             f_past_valid = 1'b0;
  reg [CNT_W+1:0] f_count_next_q;

  always @(posedge clk) begin
    f_past_valid   <= !chk_off;
    f_count_next_q <= chk_count_next;
  end

  always @(posedge clk) begin
    if (!chk_off) begin
      fifo_no_write_full_f : assert (!chk_push || (count_i < DEPTH));
      fifo_no_read_empty_f : assert (!out_valid_i || (count_i != 0));
      fifo_count_max_f : assert (count_i <= DEPTH);
      fifo_flags_f : assert ((in_ready_i == (count_i != DEPTH)) && (out_valid_i == (count_i != 0)));
      if (f_past_valid) begin
        fifo_count_step_f : assert ({2'b00, count_i} == f_count_next_q);
      end
    end
  end
`endif

endmodule
