// ehn_pipe_reg: one forward register stage on a valid/ready channel.
// The output is a register; in_ready_o = !out_valid_o | out_ready_i, so the stage takes a new
// word in the cycle its current word leaves and the channel runs at full throughput. The ready
// path is combinational from out_ready_i to in_ready_o (use ehn_skid to cut it).
// Latency: one cycle from in handshake to out_valid_o.
// Handshakes: valid/ready on both sides; out_valid_o and out_data_o are held until out_ready_i.

module ehn_pipe_reg #(
  parameter WIDTH = 8
) (
  input  wire             clk,
  input  wire             rst_n,
  // Input channel
  input  wire             in_valid_i,
  output wire             in_ready_o,
  input  wire [WIDTH-1:0] in_data_i,
  // Output channel
  output wire             out_valid_o,
  input  wire             out_ready_i,
  output wire [WIDTH-1:0] out_data_o
);

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("ehn_pipe_reg: WIDTH must be at least 1");
    end
  endgenerate

  reg              pipe_valid_q;
  reg              pipe_valid_d;
  reg  [WIDTH-1:0] pipe_data_q;
  wire             pipe_load;

  assign in_ready_o = !pipe_valid_q || out_ready_i;
  assign pipe_load  = in_valid_i && in_ready_o;

  // The stage is full after a load, empty after its word leaves without a new one.
  always @* begin
    pipe_valid_d = pipe_valid_q;
    if (in_ready_o) begin
      pipe_valid_d = in_valid_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= pipe_valid_d;
    end
  end

  // Datapath register: enable only, no reset.
  always @(posedge clk) begin
    if (pipe_load) begin
      pipe_data_q <= in_data_i;
    end
  end

  assign out_valid_o = pipe_valid_q;
  assign out_data_o  = pipe_data_q;

endmodule
