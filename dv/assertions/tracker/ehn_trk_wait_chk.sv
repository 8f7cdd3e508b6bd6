// ehn_trk_wait_chk: full-set waits wake one waiter per event (doc/units/tracker.rst, Waits;
// doc/protocol.rst, Back-invalidation). Per cycle out of reset: at most one entry is woken by
// a set event and at most one by the victim wake; at most one entry is woken for a victim
// entry and not yet acted on; a woken flag is held only by a valid entry.
// Checked from the first rising clk that samples rst_n low on (random initial state before).

module ehn_trk_wait_chk #(
  parameter TRK_DEPTH = 16
) (
  input wire                 clk,
  input wire                 rst_n,
  input wire [TRK_DEPTH-1:0] valid_i,
  input wire [TRK_DEPTH-1:0] set_wake_i,
  input wire [TRK_DEPTH-1:0] vic_wake_i,
  input wire [TRK_DEPTH-1:0] set_woke_i,
  input wire [TRK_DEPTH-1:0] vic_woke_i
);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  wait_set_one :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(set_wake_i))
  else $error("ehn_trk_wait_chk: one set event woke more than one waiter");

  wait_vic_one :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(vic_wake_i))
  else $error("ehn_trk_wait_chk: the victim wake woke more than one waiter");

  wait_vic_turn :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(vic_woke_i))
  else $error("ehn_trk_wait_chk: two entries woken for a victim entry at once");

  wait_woke_valid :
  assert property (@(posedge clk) disable iff (chk_off)
    ((set_woke_i | vic_woke_i) & ~valid_i) == {TRK_DEPTH{1'b0}})
  else $error("ehn_trk_wait_chk: a woken flag on a free entry");

endmodule
