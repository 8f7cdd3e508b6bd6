// ehn_trk_turn_chk: woken lookups and new requests share the lookup slot in turn
// (doc/units/tracker.rst, Ordering and Stalls). Out of reset: when the woken-lookup register's
// lookup is taken while a new request with a free entry waits, the register is empty in the
// next cycle, so the new request's lookup is offered then: a new request waits for at most one
// woken lookup. Checked from the first rising clk that samples rst_n low on.

module ehn_trk_turn_chk (
  input wire clk,
  input wire rst_n,
  input wire wk_valid_i,
  input wire lk_ready_i,
  input wire lk_new_want_i
);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  turn_new_next :
  assert property (@(posedge clk) disable iff (chk_off)
    (wk_valid_i && lk_ready_i && lk_new_want_i) |=> !wk_valid_i)
  else $error("ehn_trk_turn_chk: a woken lookup took the slot twice while a new request waited");

endmodule
