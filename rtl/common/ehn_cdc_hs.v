// ehn_cdc_hs: clock-domain crossing of a valid/ready channel with a held payload.
// Two-phase handshake: a source handshake loads src_data_i into a source register and
// toggles the request bit; the request crosses through ehn_sync; the destination presents the
// source register as dst_data_o while the request and acknowledge bits differ; the destination
// handshake toggles the acknowledge bit, which crosses back and frees the source side.
// Only the request and acknowledge bits are synchronized: the payload register does not change
// from the toggle of the request until the acknowledge has returned, so it is stable for at
// least one destination cycle before dst_valid_o rises. The payload path needs a max-delay
// constraint of one destination clock period instead of a false path.
// Latency: dst_valid_o two to three dst_clk edges after the source handshake; src_ready_o
// again two to three src_clk edges after the destination handshake; one word per round trip.
// Handshakes: valid/ready on both sides; dst_valid_o and dst_data_o are held until dst_ready_i.
// Reset: each side resets with its own reset; both must be reset together (a reset of one side
// alone can lose or repeat the word in flight).

module ehn_cdc_hs #(
  parameter WIDTH = 8
) (
  // Source domain
  input  wire             src_clk,
  input  wire             src_rst_n,
  input  wire             src_valid_i,
  output wire             src_ready_o,
  input  wire [WIDTH-1:0] src_data_i,
  // Destination domain
  input  wire             dst_clk,
  input  wire             dst_rst_n,
  output wire             dst_valid_o,
  input  wire             dst_ready_i,
  output wire [WIDTH-1:0] dst_data_o
);

  generate
    if (WIDTH < 1) begin : g_bad_width
      $error("ehn_cdc_hs: WIDTH must be at least 1");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Source domain: request toggle and held payload
  // -------------------------------------------------------------------------
  reg              src_req_q;
  reg              src_req_d;
  reg              dst_ack_q;
  reg              dst_ack_d;
  reg  [WIDTH-1:0] src_data_q;
  wire             src_ack_sync;
  wire             src_load;

  // Idle when the acknowledge has caught up with the request.
  assign src_ready_o = (src_req_q == src_ack_sync);
  assign src_load    = src_valid_i && src_ready_o;

  always @* begin
    src_req_d = src_req_q;
    if (src_load) begin
      src_req_d = !src_req_q;
    end
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_q <= 1'b0;
    end else begin
      src_req_q <= src_req_d;
    end
  end

  // Payload register: loaded only while idle, so it is stable while the request crosses.
  always @(posedge src_clk) begin
    if (src_load) begin
      src_data_q <= src_data_i;
    end
  end

  ehn_sync #(
    .WIDTH    (1),
    .RESET_VAL(1'b0)
  ) u_ack_sync (
    .clk  (src_clk),
    .rst_n(src_rst_n),
    .d_i  (dst_ack_q),
    .q_o  (src_ack_sync)
  );

  // -------------------------------------------------------------------------
  // Destination domain: request detection and acknowledge toggle
  // -------------------------------------------------------------------------
  wire dst_req_sync;

  ehn_sync #(
    .WIDTH    (1),
    .RESET_VAL(1'b0)
  ) u_req_sync (
    .clk  (dst_clk),
    .rst_n(dst_rst_n),
    .d_i  (src_req_q),
    .q_o  (dst_req_sync)
  );

  assign dst_valid_o = (dst_req_sync != dst_ack_q);

  always @* begin
    dst_ack_d = dst_ack_q;
    if (dst_valid_o && dst_ready_i) begin
      dst_ack_d = !dst_ack_q;
    end
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_ack_q <= 1'b0;
    end else begin
      dst_ack_q <= dst_ack_d;
    end
  end

  // The payload crosses unsynchronized: it is held from before the request toggle until after
  // the acknowledge returns.
  assign dst_data_o = src_data_q;

endmodule
