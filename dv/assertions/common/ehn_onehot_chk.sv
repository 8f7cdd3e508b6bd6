// ehn_onehot_chk: a vector is one-hot (ALLOW_ZERO = 0) or one-hot or zero (ALLOW_ZERO = 1).
// CLOCKED = 1 checks at each rising clk out of reset (concurrent SVA; with FORMAL defined an
// immediate assertion in a clocked block, the form that Yosys/sby proves), from the first
// rising clk that samples rst_n low (chk_rst_seen_q) on: before it, under random initial
// state, rst_n and the vector hold arbitrary values. CLOCKED = 0 is for the combinational
// cells, which have no clock: a deferred immediate assertion, evaluated once the time step has
// settled, so no intermediate value fires it (simulation only).

module ehn_onehot_chk #(
  parameter N          = 4,
  parameter ALLOW_ZERO = 1,
  parameter CLOCKED    = 1
) (
  input wire         clk,
  input wire         rst_n,
  input wire [N-1:0] vec_i
);

  wire chk_ok = ((vec_i & (vec_i - 1'b1)) == {N{1'b0}}) &&
                ((ALLOW_ZERO != 0) || (vec_i != {N{1'b0}}));

  generate
    if (CLOCKED != 0) begin : g_clocked
      // Set at the first rising clk that samples rst_n low, never cleared. Testbench code:
      // the initial value is what keeps the checker quiet before the first reset.
      reg  chk_rst_seen_q;
      wire chk_off = !rst_n || !chk_rst_seen_q;

      initial chk_rst_seen_q = 1'b0;
      always @(posedge clk) begin
        if (!rst_n) begin
          chk_rst_seen_q <= 1'b1;
        end
      end
`ifndef FORMAL
      onehot_ok :
      assert property (@(posedge clk) disable iff (chk_off) chk_ok)
      else $error("ehn_onehot_chk: vector not one-hot");
`else
      always @(posedge clk) begin
        if (!chk_off) begin
          onehot_ok_f : assert (chk_ok);
        end
      end
`endif
    end else begin : g_comb
      wire unused_clk = clk;
`ifndef FORMAL
      always_comb begin
        onehot_ok_comb :
        assert final (!rst_n || chk_ok)
        else $error("ehn_onehot_chk: vector not one-hot");
      end
`endif
    end
  endgenerate

endmodule
