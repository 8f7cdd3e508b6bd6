// ehn_sm_tmo_chk: checks of the timeout unit's pick stages (doc/units/safety.rst, Timeouts).
// Each kind's s1 pick register is one-hot or zero and its valid bit equals its OR; the s2
// take is one-hot or zero and takes only a kind that holds a pick. Armed at the first rising
// clk that samples rst_n low (under random initial state nothing holds before it).

module ehn_sm_tmo_chk #(
  parameter TRK_DEPTH = 16,
  parameter KINDS     = 3
) (
  input wire                       clk,
  input wire                       rst_n,
  input wire [KINDS*TRK_DEPTH-1:0] pick_i,      // s1 one-hot picks, kind k at k*TRK_DEPTH
  input wire [          KINDS-1:0] pick_vld_i,  // s1 valid bits
  input wire [          KINDS-1:0] take_i       // s2 take, one bit per kind
);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  genvar k;
  generate
    for (k = 0; k < KINDS; k = k + 1) begin : g_kind
      wire [TRK_DEPTH-1:0] pick = pick_i[k*TRK_DEPTH+:TRK_DEPTH];

      pick_onehot :
      assert property (@(posedge clk) disable iff (chk_off)
        ((pick & (pick - 1'b1)) == {TRK_DEPTH{1'b0}}))
      else $error("ehn_sm_tmo_chk: kind %0d pick register not one-hot", k);

      pick_valid :
      assert property (@(posedge clk) disable iff (chk_off) (pick_vld_i[k] == |pick))
      else $error("ehn_sm_tmo_chk: kind %0d pick valid differs from its pick register", k);
    end
  endgenerate

  take_onehot :
  assert property (@(posedge clk) disable iff (chk_off)
    ((take_i & (take_i - 1'b1)) == {KINDS{1'b0}}))
  else $error("ehn_sm_tmo_chk: s2 takes more than one kind");

  take_held :
  assert property (@(posedge clk) disable iff (chk_off) ((take_i & ~pick_vld_i) == {KINDS{1'b0}}))
  else $error("ehn_sm_tmo_chk: s2 takes a kind with no pick");

endmodule
