// ehn_clk_gate: integrated clock gate.
// clk_o = clk_i while the enable sampled during the low phase of clk_i is high; the enable
// is en_i | test_en_i (test_en_i keeps the clock running for scan). The enable is held by a
// latch that is transparent while clk_i is low, so clk_o has no glitch when en_i changes
// anywhere in the cycle; en_i must settle before the rising edge of clk_i.
// With EHN_ASAP7 defined (synthesis) the ASAP7 ICG cell ICGx1_ASAP7_75t_R is instantiated
// (pins CLK, ENA, SE, GCLK); otherwise a behavioural latch and AND model it. The latch
// clk_gate_en_l of the behavioural model is intended (doc/units/common.rst).
// Latency: none; clk_o rises with clk_i in enabled cycles. Handshakes: none.

module ehn_clk_gate (
  // Free-running clock in
  input  wire clk_i,
  // Functional and test enables
  input  wire en_i,
  input  wire test_en_i,
  // Gated clock out
  output wire clk_o
);

`ifdef EHN_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk_i),
    .ENA (en_i),
    .SE  (test_en_i),
    .GCLK(clk_o)
  );
`else
  reg clk_gate_en_l;

  // Intended latch: transparent while clk_i is low, closed while it is high.
  // verilator lint_off LATCH
  always @* begin
    if (!clk_i) begin
      clk_gate_en_l = en_i || test_en_i;
    end
  end
  // verilator lint_on LATCH

  assign clk_o = clk_i && clk_gate_en_l;
`endif

endmodule
