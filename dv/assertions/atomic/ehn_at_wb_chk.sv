// ehn_at_wb_chk: properties of the atomic unit's write-back output (wb_*, to the memory
// interface) and its done event (doc/units/atomic.rst, Ports). The channel is valid/ready
// (ehn_hs_chk); done_valid pulses exactly in the cycle after each wb handshake, naming the
// entry of that write.
// Checks start at the first rising clk that samples rst_n low.
// Latency: none (checker only). Handshakes: observes wb_* and done_*.

module ehn_at_wb_chk #(
  parameter TRK_DEPTH = 16,
  parameter LINE_W    = 34
) (
  input wire                         clk,
  input wire                         rst_n,
  // Write-back of the result line
  input wire                         wb_valid_i,
  input wire                         wb_ready_i,
  input wire [$clog2(TRK_DEPTH)-1:0] wb_trk_i,
  input wire [           LINE_W-1:0] wb_line_i,
  input wire [                511:0] wb_data_i,
  input wire                         wb_poison_i,
  // Done event to the tracker
  input wire                         done_valid_i,
  input wire [$clog2(TRK_DEPTH)-1:0] done_trk_i
);

  localparam TRK_W = $clog2(TRK_DEPTH);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  ehn_hs_chk #(
    .WIDTH(TRK_W + LINE_W + 512 + 1)
  ) u_hs_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(wb_valid_i),
    .ready_i(wb_ready_i),
    .data_i ({wb_trk_i, wb_line_i, wb_data_i, wb_poison_i})
  );

  reg             hs_q;
  reg [TRK_W-1:0] hs_trk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_q <= 1'b0;
    end else begin
      hs_q <= wb_valid_i && wb_ready_i;
    end
  end

  always @(posedge clk) begin
    hs_trk_q <= wb_trk_i;
  end

  done_after_wb :
  assert property (@(posedge clk) disable iff (chk_off) done_valid_i == hs_q)
  else $error("ehn_at_wb_chk: done pulse not exactly one cycle after a write-back handshake");

  done_names_wb :
  assert property (@(posedge clk) disable iff (chk_off) done_valid_i |-> done_trk_i == hs_trk_q)
  else
    $error(
        "ehn_at_wb_chk: done names entry %0d, the write-back was entry %0d", done_trk_i, hs_trk_q
    );

endmodule
