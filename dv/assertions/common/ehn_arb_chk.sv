// ehn_arb_chk: grant properties of an arbiter, bound to every ehn_rr_arb and ehn_wrr_arb
// (ehn_common_bind.sv). Checked: the grant is one-hot or zero, goes only to a requester, is
// given whenever some requester asks, and the grant index names the granted requester.
// Concurrent SVA for simulation (Verilator --assert); with FORMAL defined the same properties
// are immediate assertions in a clocked block, the form that Yosys/sby proves.
// Checks start at the first rising clk that samples rst_n low (chk_rst_seen_q): before it,
// under random initial state, rst_n and the cell's registers hold arbitrary values.

module ehn_arb_chk #(
  parameter N     = 4,
  parameter IDX_W = 2
) (
  input wire             clk,
  input wire             rst_n,
  input wire [    N-1:0] req_i,
  input wire [    N-1:0] gnt_i,
  input wire [IDX_W-1:0] gnt_idx_i
);

  // Set at the first rising clk that samples rst_n low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset.
  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  wire chk_onehot0 = (gnt_i & (gnt_i - 1'b1)) == {N{1'b0}};
  wire chk_to_req = (gnt_i & ~req_i) == {N{1'b0}};
  wire chk_some = (req_i == {N{1'b0}}) || (gnt_i != {N{1'b0}});
  wire chk_idx_match = (gnt_i == {N{1'b0}}) || gnt_i[gnt_idx_i];

`ifndef FORMAL
  arb_gnt_onehot0 :
  assert property (@(posedge clk) disable iff (chk_off) chk_onehot0)
  else $error("ehn_arb_chk: grant not one-hot");

  arb_gnt_to_req :
  assert property (@(posedge clk) disable iff (chk_off) chk_to_req)
  else $error("ehn_arb_chk: grant to a requester that does not ask");

  arb_gnt_some :
  assert property (@(posedge clk) disable iff (chk_off) chk_some)
  else $error("ehn_arb_chk: requests but no grant");

  arb_gnt_idx :
  assert property (@(posedge clk) disable iff (chk_off) chk_idx_match)
  else $error("ehn_arb_chk: grant index does not match the grant");
`else
  always @(posedge clk) begin
    if (!chk_off) begin
      arb_gnt_onehot0_f : assert (chk_onehot0);
      arb_gnt_to_req_f : assert (chk_to_req);
      arb_gnt_some_f : assert (chk_some);
      arb_gnt_idx_f : assert (chk_idx_match);
    end
  end
`endif

endmodule
