// ehn_ing_rspo_chk: the tracker's response input of the RSP output (ehn_ccp_rsp_out) never
// waits: the tracker sends a response only for a port with response credits, so the port's
// tracker queue has room whenever rsp_valid_i is high (doc/units/ingress.rst, response
// output). Bound to every instance (ehn_ing_bind.sv).
// One clocked assertion of one expression (Verilator and Yosys/sby). Checks start at the
// first rising clk that samples rst_n low (chk_rst_seen_q).

module ehn_ing_rspo_chk (
  input wire clk,
  input wire rst_n,
  input wire rsp_valid_i,
  input wire rsp_ready_o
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

  rspo_trk_never_waits :
  assert property (@(posedge clk) chk_off || !rsp_valid_i || rsp_ready_o)
  else $error("ehn_ing_rspo_chk: tracker response offered to a full queue");

endmodule
