// ehn_ing_age: the 2-bit age of one timed wait of the ingress (doc/units/ingress.rst,
// Recovery). clr_i sets it to 0 and wins; otherwise adv_i (a tick of the time base in which
// the wait goes on and is not on hold) advances it by one until it reaches 3, where it stays
// until cleared. end_o is high at 3: the waiter is retired. A wait is thus retired after 2 to
// 3 periods of the time base.
// Latency: registered; end_o rises in the cycle after the third counted tick.
// Handshakes: none (levels).

module ehn_ing_age (
  input  wire       clk,
  input  wire       rst_n,
  input  wire       clr_i,  // the wait has ended, has not begun, or the port is cleared
  input  wire       adv_i,  // one counted tick of the time base
  output wire [1:0] age_o,
  output wire       end_o
);

  localparam [1:0] AGE_END = 2'd3;

  reg [1:0] age_q;
  reg [1:0] age_d;

  always @* begin
    age_d = age_q;
    if (clr_i) begin
      age_d = 2'd0;
    end else if (adv_i && (age_q != AGE_END)) begin
      age_d = age_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= 2'd0;
    end else begin
      age_q <= age_d;
    end
  end

  assign age_o = age_q;
  assign end_o = age_q == AGE_END;

endmodule
