// ehn_at_op_chk: properties of the atomic unit's operand capture (op_*, from the tracker) and
// its write-data slot read and release (op_wd_*, op_rel_*, to the ingress; doc/units/atomic.rst,
// Ports). The slot read names the capture's port and slot in the capture cycle; the release
// pulses exactly one cycle after each capture and names that capture's port and slot.
// Checks start at the first rising clk that samples rst_n low.
// Latency: none (checker only). Handshakes: observes the op_* event and the release pulse.

module ehn_at_op_chk #(
  parameter SLOT_W = 2  // write-data slot index width (CCP_WD_SLOT_W)
) (
  input wire              clk,
  input wire              rst_n,
  // Operand capture event
  input wire              op_valid_i,
  input wire [       3:0] op_port_i,
  input wire [SLOT_W-1:0] op_slot_i,
  // Slot read select and release
  input wire [       3:0] op_wd_port_i,
  input wire [SLOT_W-1:0] op_wd_slot_i,
  input wire              op_rel_valid_i,
  input wire [       3:0] op_rel_port_i,
  input wire [SLOT_W-1:0] op_rel_slot_i
);

  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  reg              cap_q;
  reg [       3:0] cap_port_q;
  reg [SLOT_W-1:0] cap_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q <= 1'b0;
    end else begin
      cap_q <= op_valid_i;
    end
  end

  always @(posedge clk) begin
    cap_port_q <= op_port_i;
    cap_slot_q <= op_slot_i;
  end

  op_rd_sel :
  assert property (@(posedge clk) disable iff (chk_off)
    op_valid_i |-> (op_wd_port_i == op_port_i) && (op_wd_slot_i == op_slot_i))
  else $error("ehn_at_op_chk: slot read does not name the capture's port and slot");

  op_rel_after_cap :
  assert property (@(posedge clk) disable iff (chk_off) op_rel_valid_i == cap_q)
  else $error("ehn_at_op_chk: release not exactly one cycle after a capture");

  op_rel_names_cap :
  assert property (@(posedge clk) disable iff (chk_off)
    op_rel_valid_i |-> (op_rel_port_i == cap_port_q) && (op_rel_slot_i == cap_slot_q))
  else
    $error(
        "ehn_at_op_chk: release names port %0d slot %0d, the capture was port %0d slot %0d",
        op_rel_port_i,
        op_rel_slot_i,
        cap_port_q,
        cap_slot_q
    );

endmodule
