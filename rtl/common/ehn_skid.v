// ehn_skid: two-entry skid buffer on a valid/ready channel, registered in both directions.
// The output entry is a register; a second (skid) entry catches the word that arrives in the
// cycle the output stalls. in_ready_o is the registered "skid entry empty", so no
// combinational path runs from out_ready_i to in_ready_o, and the channel runs at full
// throughput while out_ready_i stays high.
// Latency: one cycle from in handshake to out_valid_o (two when the word waited in the skid
// entry). Ordering: first in, first out.
// Handshakes: valid/ready on both sides; out_valid_o and out_data_o are held until out_ready_i.

module ehn_skid #(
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
      $error("ehn_skid: WIDTH must be at least 1");
    end
  endgenerate

  reg              skid_out_valid_q;
  reg              skid_out_valid_d;
  reg  [WIDTH-1:0] skid_out_data_q;
  reg              skid_buf_valid_q;
  reg              skid_buf_valid_d;
  reg  [WIDTH-1:0] skid_buf_data_q;
  wire             skid_push;
  wire             skid_out_free;
  wire             skid_out_load;
  wire             skid_buf_load;

  assign in_ready_o    = !skid_buf_valid_q;
  assign skid_push     = in_valid_i && in_ready_o;
  // The output entry can take a word when it is empty or its word leaves this cycle.
  assign skid_out_free = !skid_out_valid_q || out_ready_i;
  // The output entry loads from the skid entry first (order), else from the input.
  assign skid_out_load = skid_out_free && (skid_buf_valid_q || skid_push);
  // A word pushed while the output entry is held goes to the skid entry.
  assign skid_buf_load = skid_push && !skid_out_free;

  always @* begin
    skid_out_valid_d = skid_out_valid_q;
    if (skid_out_free) begin
      skid_out_valid_d = skid_buf_valid_q || skid_push;
    end
  end

  always @* begin
    skid_buf_valid_d = skid_buf_valid_q;
    if (skid_buf_load) begin
      skid_buf_valid_d = 1'b1;
    end else if (skid_out_free) begin
      skid_buf_valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_out_valid_q <= 1'b0;
      skid_buf_valid_q <= 1'b0;
    end else begin
      skid_out_valid_q <= skid_out_valid_d;
      skid_buf_valid_q <= skid_buf_valid_d;
    end
  end

  // Datapath registers: enables only, no reset.
  always @(posedge clk) begin
    if (skid_out_load) begin
      skid_out_data_q <= skid_buf_valid_q ? skid_buf_data_q : in_data_i;
    end
  end

  always @(posedge clk) begin
    if (skid_buf_load) begin
      skid_buf_data_q <= in_data_i;
    end
  end

  assign out_valid_o = skid_out_valid_q;
  assign out_data_o  = skid_out_data_q;

endmodule
