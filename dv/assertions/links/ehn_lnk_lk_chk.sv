// ehn_lnk_lk_chk: the lookup link, tracker to snoop filter (doc/architecture.rst, Tracker to
// snoop filter: lookup): valid held until ready, line and sideband stable while stalled,
// valid known out of reset (ehn_hs_chk); lk_kill only in the cycle after an accepted lookup
// (it cancels that lookup). Bound in ehn_top by ehn_top_link_bind.sv.
// Latency: none (checker only). Handshakes: observes lk_valid / lk_ready and lk_kill.

module ehn_lnk_lk_chk #(
  parameter LINE_W = 34,
  parameter SIDE_W = 21
) (
  input wire              clk,
  input wire              rst_n,
  // Lookup
  input wire              valid_i,
  input wire              ready_i,
  input wire [LINE_W-1:0] line_i,
  input wire [SIDE_W-1:0] side_i,
  input wire              kill_i
);

  ehn_hs_chk #(
    .WIDTH(LINE_W + SIDE_W)
  ) u_hs (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(valid_i),
    .ready_i(ready_i),
    .data_i ({line_i, side_i})
  );

  // Set at the first rising clk that samples rst_n low (as in ehn_hs_chk). Testbench code.
  reg  chk_rst_seen_q;
  reg  chk_acc_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    chk_acc_q <= valid_i && ready_i;
  end

  lk_kill_after_accept :
  assert property (@(posedge clk) disable iff (chk_off) kill_i |-> chk_acc_q)
  else $error("ehn_lnk_lk_chk: lk_kill without a lookup accepted in the previous cycle");

  lk_kill_known :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(kill_i))
  else $error("ehn_lnk_lk_chk: lk_kill unknown out of reset");

endmodule
