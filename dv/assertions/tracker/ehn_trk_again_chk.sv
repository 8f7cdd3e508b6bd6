// ehn_trk_again_chk: the recovery recall's relook (doc/units/tracker.rst, Recovery recall).
// Per cycle out of reset: only victim entries (VIC_MASK) hold a recall step or relook for one;
// an entry with a recall step pending is valid and does not free; a relook is set only for a
// valid entry and clears its step.
// Checked from the first rising clk that samples rst_n low on (random initial state before).

module ehn_trk_again_chk #(
  parameter                 TRK_DEPTH = 16,
  parameter [TRK_DEPTH-1:0] VIC_MASK  = {TRK_DEPTH{1'b0}}
) (
  input wire                 clk,
  input wire                 rst_n,
  input wire [TRK_DEPTH-1:0] valid_i,
  input wire [TRK_DEPTH-1:0] again_i,
  input wire [TRK_DEPTH-1:0] again_go_i,
  input wire [TRK_DEPTH-1:0] complete_i
);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  again_victim :
  assert property (@(posedge clk) disable iff (chk_off)
    ((again_i | again_go_i) & ~VIC_MASK) == {TRK_DEPTH{1'b0}})
  else $error("ehn_trk_again_chk: a recall step on an entry that is not a victim entry");

  again_valid :
  assert property (@(posedge clk) disable iff (chk_off)
    ((again_i | again_go_i) & ~valid_i) == {TRK_DEPTH{1'b0}})
  else $error("ehn_trk_again_chk: a recall step on a free entry");

  again_no_free :
  assert property (@(posedge clk) disable iff (chk_off)
    ((again_i | again_go_i) & complete_i) == {TRK_DEPTH{1'b0}})
  else $error("ehn_trk_again_chk: an entry with a recall step frees");

endmodule
