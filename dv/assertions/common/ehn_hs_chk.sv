// ehn_hs_chk: properties of one valid/ready channel, bound to every channel of the common
// cells (ehn_common_bind.sv). Checked: the producer holds valid until ready; the payload is
// stable while the channel stalls; valid is never unknown out of reset.
// Concurrent SVA for simulation (Verilator --assert); with FORMAL defined the same properties
// are immediate assertions in a clocked block, the form that Yosys/sby proves.
// Checks start at the first rising clk that samples rst_n low (chk_rst_seen_q): before it,
// under random initial state, rst_n and the cell's registers hold arbitrary values.

module ehn_hs_chk #(
  parameter WIDTH = 1
) (
  input wire             clk,
  input wire             rst_n,
  input wire             valid_i,
  input wire             ready_i,
  input wire [WIDTH-1:0] data_i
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

`ifndef FORMAL
  hs_valid_held :
  assert property (@(posedge clk) disable iff (chk_off) valid_i && !ready_i |=> valid_i)
  else $error("ehn_hs_chk: valid dropped before ready");

  hs_data_stable :
  assert property (@(posedge clk) disable iff (chk_off) valid_i && !ready_i |=> $stable(data_i))
  else $error("ehn_hs_chk: payload changed while stalled");

  hs_valid_known :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(valid_i))
  else $error("ehn_hs_chk: valid unknown out of reset");
`else
  reg             f_past_valid = 1'b0;
  reg             f_stall_q = 1'b0;
  reg [WIDTH-1:0] f_data_q;

  always @(posedge clk) begin
    f_past_valid <= 1'b1;
    f_stall_q    <= !chk_off && valid_i && !ready_i;
    f_data_q     <= data_i;
  end

  always @(posedge clk) begin
    if (f_past_valid && !chk_off && f_stall_q) begin
      hs_valid_held_f : assert (valid_i);
      hs_data_stable_f : assert (data_i == f_data_q);
    end
  end
`endif

endmodule
