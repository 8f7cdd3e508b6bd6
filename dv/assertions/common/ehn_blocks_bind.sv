// ehn_blocks_bind.sv: attaches the property modules proved by SymbiYosys (make formal-blocks,
// dv/formal/blocks) to every instance of the arbiters, FIFOs and skid buffers, by module type,
// so the same properties run as concurrent SVA in every simulation. Parameters in the bind
// statements are those of the bound instance.

bind ehn_rr_arb ehn_arb_fair_chk #(
  .N       (N),
  .WEIGHT_W(1),
  .WEIGHTED(0)
) u_fair_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .req_i   (req_i),
  .gnt_i   (gnt_o),
  .take_i  (take_i),
  .weight_i({N{1'b0}})
);

bind ehn_wrr_arb ehn_arb_fair_chk #(
  .N       (N),
  .WEIGHT_W(WEIGHT_W),
  .WEIGHTED(1)
) u_fair_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .req_i   (req_i),
  .gnt_i   (gnt_o),
  .take_i  (take_i),
  .weight_i(weight_i)
);

bind ehn_fifo ehn_queue_chk #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_queue_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .in_valid_i (in_valid_i),
  .in_ready_i (in_ready_o),
  .in_data_i  (in_data_i),
  .out_valid_i(out_valid_o),
  .out_ready_i(out_ready_i),
  .out_data_i (out_data_o)
);

bind ehn_skid ehn_queue_chk #(
  .WIDTH(WIDTH),
  .DEPTH(2)
) u_queue_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .in_valid_i (in_valid_i),
  .in_ready_i (in_ready_o),
  .in_data_i  (in_data_i),
  .out_valid_i(out_valid_o),
  .out_ready_i(out_ready_i),
  .out_data_i (out_data_o)
);
