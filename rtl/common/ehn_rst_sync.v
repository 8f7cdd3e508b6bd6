// ehn_rst_sync: reset synchronizer, asynchronous assertion and synchronous release.
// rst_n_o goes low as soon as rst_n_i goes low (no clock needed) and goes high on the second
// rising clk edge after rst_n_i has gone high, so every flop on rst_n_o leaves reset in the
// same cycle, clear of the recovery and removal window. With test_mode_i high (scan test)
// rst_n_o is rst_n_i itself, so that every flop's reset is controlled from the reset pin;
// test_mode_i is a static level, tied low in functional use.
// Latency: release two clk edges after rst_n_i rises (none in test mode). Handshakes: none.

module ehn_rst_sync (
  // Clock of the domain that uses the reset
  input  wire clk,
  // Asynchronous active-low reset in
  input  wire rst_n_i,
  // Scan test mode: the synchronizer is bypassed (static, 0 in functional use)
  input  wire test_mode_i,
  // Active-low reset out: asynchronous assertion, synchronous release
  output wire rst_n_o
);

  reg rst_meta_q;
  reg rst_out_q;

  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
    end
  end

  assign rst_n_o = test_mode_i ? rst_n_i : rst_out_q;

endmodule
