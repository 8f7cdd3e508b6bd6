// ehn_lnk_ready_chk: a ready that the pages state is high whenever valid is (a constant-1
// ready: valid_i tied 1), checked out of reset. Used by the link checkers of
// ehn_top_link_bind.sv whose page states such a ready (memory read requests, memory data, the
// tracker's responses).
// Latency: none (checker only). Handshakes: observes valid_i / ready_i.

module ehn_lnk_ready_chk (
  input wire clk,
  input wire rst_n,
  input wire valid_i,
  input wire ready_i
);

  // Set at the first rising clk that samples rst_n low (as in ehn_hs_chk). Testbench code.
  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  lnk_ready_high :
  assert property (@(posedge clk) disable iff (chk_off) valid_i |-> ready_i)
  else $error("ehn_lnk_ready_chk: ready low where the page states it high");

endmodule
