// ehn_at_ln_chk: properties of the atomic unit's line input (ln_*, from direct transfer;
// doc/units/atomic.rst, Ports). The channel is valid/ready (valid held until ready, payload
// stable, valid known: ehn_hs_chk). A line handshake names an entry whose ATOMIC record was
// captured (op_valid) at least two cycles earlier and has not yet had its line: the record is
// in the record RAM from the cycle after the capture, and each ATOMIC gets one line.
// Checks start at the first rising clk that samples rst_n low.
// Latency: none (checker only). Handshakes: observes ln_* and the capture event op_*.

module ehn_at_ln_chk #(
  parameter TRK_DEPTH = 16
) (
  input wire                         clk,
  input wire                         rst_n,
  // Operand capture event (the ATOMIC's admission)
  input wire                         op_valid_i,
  input wire [$clog2(TRK_DEPTH)-1:0] op_trk_i,
  // Line input
  input wire                         ln_valid_i,
  input wire                         ln_ready_i,
  input wire [$clog2(TRK_DEPTH)-1:0] ln_trk_i,
  input wire [                511:0] ln_data_i,
  input wire                         ln_poison_i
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
    .WIDTH(TRK_W + 512 + 1)
  ) u_hs_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(ln_valid_i),
    .ready_i(ln_ready_i),
    .data_i ({ln_trk_i, ln_data_i, ln_poison_i})
  );

  // Entries with a record written and no line yet. The capture is registered once (cap_q) so
  // that the record counts from the cycle after its RAM write, as the unit's page states.
  reg                  cap_q;
  reg  [    TRK_W-1:0] cap_trk_q;
  reg  [TRK_DEPTH-1:0] pend_q;
  wire                 ln_hs = ln_valid_i && ln_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q  <= 1'b0;
      pend_q <= {TRK_DEPTH{1'b0}};
    end else begin
      cap_q <= op_valid_i;
      if (ln_hs) begin
        pend_q[ln_trk_i] <= 1'b0;
      end
      if (cap_q) begin
        pend_q[cap_trk_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (op_valid_i) begin
      cap_trk_q <= op_trk_i;
    end
  end

  ln_has_record :
  assert property (@(posedge clk) disable iff (chk_off) ln_hs |-> pend_q[ln_trk_i])
  else $error("ehn_at_ln_chk: line for entry %0d, which has no ATOMIC record waiting", ln_trk_i);

endmodule
