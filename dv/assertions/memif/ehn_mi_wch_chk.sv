// ehn_mi_wch_chk: properties of one port's write channel (ehn_memif_wch), bound to every
// instance (ehn_memif_bind.sv). Checked: a B response names at most one entry (the oldest
// awaiting write of its AWID); an entry the B names awaits B; a write timeout never ends an
// entry in a cycle with a B response; a write ended as lost is the newest of its line.
// Concurrent SVA for simulation (Verilator --assert). Checks start at the first rising clk
// that samples rst_n low.

module ehn_mi_wch_chk #(
  parameter WBB_DEPTH = 64
) (
  input wire                 clk,
  input wire                 rst_n,
  input wire [WBB_DEPTH-1:0] bmatch_i,     // entries the present BID names
  input wire [WBB_DEPTH-1:0] await_i,      // entries awaiting B
  input wire                 bvalid_i,
  input wire                 tmo_take_i,   // a due entry is ended now
  input wire                 fin_valid_i,
  input wire                 fin_lost_i,
  input wire                 fin_newest_i  // the finishing entry is the newest of its line
);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  wch_b_one :
  assert property (@(posedge clk) disable iff (chk_off) bvalid_i |-> $onehot0(bmatch_i))
  else $error("ehn_mi_wch_chk: a BID names more than one awaiting write");

  wch_b_await :
  assert property (@(posedge clk) disable iff (chk_off) (bmatch_i & ~await_i) == '0)
  else $error("ehn_mi_wch_chk: a BID names an entry that awaits no B");

  wch_tmo_no_b :
  assert property (@(posedge clk) disable iff (chk_off) tmo_take_i |-> !bvalid_i)
  else $error("ehn_mi_wch_chk: a timeout taken in a cycle with a B response");

  wch_lost_newest :
  assert property (@(posedge clk) disable iff (chk_off) fin_valid_i && fin_lost_i |-> fin_newest_i)
  else $error("ehn_mi_wch_chk: an entry that is not the newest of its line ended as lost");

endmodule
