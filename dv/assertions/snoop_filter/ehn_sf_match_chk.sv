// ehn_sf_match_chk: at most one good way of a set holds the looked-up line (doc/units/
// snoop_filter.rst, Entry and row layout: only good ways hit; the protocol engine allocates
// only into a way reported empty). Combinational stage logic: checked in every cycle in
// which valid_i (the stage holds a lookup) is high, out of reset.

module ehn_sf_match_chk #(
  parameter WAYS = 16
) (
  input wire            clk,
  input wire            rst_n,
  input wire            valid_i,
  input wire [WAYS-1:0] hit_vec_i
);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  one_hit :
  assert property (@(posedge clk) disable iff (chk_off) valid_i |-> $onehot0(hit_vec_i))
  else $error("ehn_sf_match_chk: two good ways hold the looked-up line");

endmodule
