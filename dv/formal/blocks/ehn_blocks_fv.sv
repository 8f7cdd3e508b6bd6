// Formal harnesses of the small control blocks (dv/formal/blocks/blocks.sby): each instantiates
// one block; the property modules of dv/assertions/common are bound to it by the same bind
// files as in simulation (ehn_common_bind.sv, ehn_blocks_bind.sv; compiled with FORMAL, as
// immediate assertions in clocked blocks). Reset is held low in the first cycle; after it,
// every input is free in every cycle, reset included, except that a valid/ready input channel
// follows the channel rules (ehn_fv_channel: valid and data held while stalled), which the
// bound input-side ehn_hs_chk checks of the producer in simulation.

// Holds rst_n low in the first cycle of every trace.
module ehn_fv_reset (
  input wire clk,
  input wire rst_n
);
  reg f_first = 1'b1;
  always @(posedge clk) begin
    f_first <= 1'b0;
  end
  always @* begin
    if (f_first) begin
      assume (!rst_n);
    end
  end
endmodule

// Assumes the channel rules of a producer: valid and data held while valid is not taken.
module ehn_fv_channel #(
  parameter WIDTH = 1
) (
  input wire             clk,
  input wire             rst_n,
  input wire             valid_i,
  input wire             ready_i,
  input wire [WIDTH-1:0] data_i
);
  reg             f_stall_q = 1'b0;
  reg [WIDTH-1:0] f_data_q;
  always @(posedge clk) begin
    f_stall_q <= rst_n && valid_i && !ready_i;
    f_data_q  <= data_i;
  end
  always @* begin
    if (rst_n && f_stall_q) begin
      assume (valid_i && (data_i == f_data_q));
    end
  end
endmodule

module ehn_rr_arb_fv #(
  parameter N = 4
) (
  input wire         clk,
  input wire         rst_n,
  input wire [N-1:0] req_i,
  input wire         take_i
);
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  wire [    N-1:0] gnt;
  wire [IDX_W-1:0] gnt_idx;

  ehn_fv_reset u_reset (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ehn_rr_arb #(
    .N(N)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (req_i),
    .take_i   (take_i),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx)
  );


endmodule

module ehn_wrr_arb_fv #(
  parameter N        = 3,
  parameter WEIGHT_W = 2
) (
  input wire                  clk,
  input wire                  rst_n,
  input wire [         N-1:0] req_i,
  input wire [N*WEIGHT_W-1:0] weight_i,
  input wire                  take_i
);
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  wire [    N-1:0] gnt;
  wire [IDX_W-1:0] gnt_idx;

  ehn_fv_reset u_reset (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ehn_wrr_arb #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (req_i),
    .weight_i (weight_i),
    .take_i   (take_i),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx)
  );


endmodule

module ehn_fifo_fv #(
  parameter WIDTH = 3,
  parameter DEPTH = 3
) (
  input wire             clk,
  input wire             rst_n,
  input wire             in_valid_i,
  input wire [WIDTH-1:0] in_data_i,
  input wire             out_ready_i
);
  localparam CNT_W = $clog2(DEPTH + 1);
  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire [CNT_W-1:0] count;

  ehn_fv_reset u_reset (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ehn_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );




  ehn_fv_channel #(
    .WIDTH(WIDTH)
  ) u_in_rules (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(in_valid_i),
    .ready_i(in_ready),
    .data_i (in_data_i)
  );
endmodule

module ehn_skid_fv #(
  parameter WIDTH = 3
) (
  input wire             clk,
  input wire             rst_n,
  input wire             in_valid_i,
  input wire [WIDTH-1:0] in_data_i,
  input wire             out_ready_i
);
  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;

  ehn_fv_reset u_reset (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ehn_skid #(
    .WIDTH(WIDTH)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data)
  );



  ehn_fv_channel #(
    .WIDTH(WIDTH)
  ) u_in_rules (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(in_valid_i),
    .ready_i(in_ready),
    .data_i (in_data_i)
  );
endmodule
