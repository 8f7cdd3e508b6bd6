// ehn_ccp_link_chk: protocol checker for one coherent-port valid/ready link with parity
// (doc/coherent_port.rst, handshake rules and links). Both directions: valid held until ready
// and the payload stable while stalled; with HAS_DATA the two beats of a message in order
// (beat 0, then beat 1 of the same message). On a link the home drives (HOME_OUT = 1): even
// parity of the control fields and of each 64-bit data lane, a legal opcode, hid below
// HID_LIMIT. Links the client drives are not parity or opcode checked: the home reports those
// faults itself, and tests inject them.
// Each property is a clocked assertion of one expression over the signals and registered
// copies of them (reset synchronously), so Verilator (--assert) and Yosys/sby read the same
// text.
// Checks start at the first rising clk that samples rst_n low (chk_rst_seen_q): before it,
// under random initial state, rst_n and the checker's registers hold arbitrary values.
// Latency: none (checker only). Handshakes: observes one link.

module ehn_ccp_link_chk #(
  parameter        CTRL_W    = 8,         // fields covered by the control parity bit
  parameter        OPC_W     = 2,         // opcode width
  parameter [15:0] OPC_LEGAL = 16'hffff,  // bit n set: opcode n is legal on the link
  parameter        HAS_DATA  = 0,         // 256-bit beats with lane parity, two per message
  parameter        HAS_HID   = 0,         // the link carries a home ID
  parameter        HID_W     = 7,
  parameter        HID_LIMIT = 128,       // TRK_DEPTH: home IDs are tracker entries
  parameter        MSG_ID_W  = 1,         // fields equal on both beats of one message
  parameter        HOME_OUT  = 0          // 1: driven by the home
) (
  // Unused inputs are expected: which fields a link checks depends on the parameters.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire                clk,
  input wire                rst_n,
  // the link
  input wire                valid,
  input wire                ready,
  input wire [  CTRL_W-1:0] ctrl,    // every field covered by par (opcode included)
  input wire                par,
  input wire [   OPC_W-1:0] opcode,
  input wire [   HID_W-1:0] hid,
  input wire                beat,
  input wire [MSG_ID_W-1:0] msg_id,
  input wire [       255:0] data,
  input wire [         3:0] dpar
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam LANE_W = 64;
  localparam LANES = 4;
  localparam [HID_W:0] HID_LIM = HID_LIMIT[HID_W:0];

  generate
    if (OPC_W < 1 || OPC_W > 4) begin : g_bad_opc_w
      $error("ehn_ccp_link_chk: OPC_W must be 1 to 4");
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] opc_idx = {{(4 - OPC_W) {1'b0}}, opcode};
  /* verilator lint_on UNUSEDSIGNAL */

  // Set at the first rising clk that samples rst_n low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset, while the
  // checker's own registers below still hold arbitrary values.
  reg        chk_rst_seen_q;
  wire       chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Registered copies: the stall of the previous cycle and its payload
  // -------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  reg                 stall_q;
  reg                 in_msg_q;  // beat 0 of a message transferred, beat 1 due next
  reg  [  CTRL_W-1:0] ctrl_q;
  reg                 par_q;
  reg  [       255:0] data_q;
  reg  [         3:0] dpar_q;
  reg  [MSG_ID_W-1:0] msg_id_q;
  reg                 msg_par_bad_q;  // beat 0 of the message had a control parity error
  /* verilator lint_on UNUSEDSIGNAL */
  wire                xfer = valid && ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_q  <= 1'b0;
      in_msg_q <= 1'b0;
    end else begin
      stall_q <= valid && !ready;
      if (xfer) begin
        in_msg_q <= (HAS_DATA != 0) && !beat;
      end
    end
  end

  always @(posedge clk) begin
    ctrl_q <= ctrl;
    par_q  <= par;
    data_q <= data;
    dpar_q <= dpar;
    if (xfer && !beat) begin
      msg_id_q      <= msg_id;
      msg_par_bad_q <= ^{ctrl, par};
    end
  end

  // Even parity per 64-bit data lane
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] dpar_calc;
  /* verilator lint_on UNUSEDSIGNAL */
  genvar i;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_lane
      assign dpar_calc[i] = ^data[i*LANE_W+:LANE_W];
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Handshake (both directions)
  // -------------------------------------------------------------------------
  ccp_valid_held :
  assert property (@(posedge clk) chk_off || !stall_q || valid)
  else $error("%m: valid dropped before ready");

  ccp_ctrl_stable :
  assert property (@(posedge clk) chk_off || !stall_q || (ctrl == ctrl_q && par == par_q))
  else $error("%m: control fields or parity changed while stalled");

  generate
    if (HAS_DATA != 0) begin : g_data
      ccp_data_stable :
      assert property (@(posedge clk) chk_off || !stall_q || (data == data_q && dpar == dpar_q))
      else $error("%m: data or data parity changed while stalled");

      ccp_beat_order :
      assert property (@(posedge clk) chk_off || !valid || beat == in_msg_q)
      else $error("%m: beat %0d where beat %0d is due", beat, in_msg_q);

      // On a link the client drives, a beat with a control parity error (beat 0 or beat 1)
      // carries fields the home does not trust and reports itself (tests inject them), so
      // its message ID is not compared.
      ccp_beat_same_msg :
      assert property (@(posedge clk) chk_off || !valid || !in_msg_q || msg_id == msg_id_q ||
                       (HOME_OUT == 0 && (msg_par_bad_q || ^{ctrl, par})))
      else $error("%m: beat 1 belongs to another message than beat 0");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Links the home drives: parity, opcode, home ID
  // -------------------------------------------------------------------------
  generate
    if (HOME_OUT != 0) begin : g_home
      ccp_ctrl_parity :
      assert property (@(posedge clk) chk_off || !valid || !(^{ctrl, par}))
      else $error("%m: control parity error");

      ccp_opcode_legal :
      assert property (@(posedge clk) chk_off || !valid || OPC_LEGAL[opc_idx])
      else $error("%m: opcode %0d is not legal on this link", opcode);

      if (HAS_DATA != 0) begin : g_dpar
        ccp_data_parity :
        assert property (@(posedge clk) chk_off || !valid || dpar == dpar_calc)
        else $error("%m: data parity error, dpar %b expected %b", dpar, dpar_calc);
      end

      if (HAS_HID != 0) begin : g_hid
        ccp_hid_range :
        assert property (@(posedge clk) chk_off || !valid || {1'b0, hid} < HID_LIM)
        else $error("%m: hid %0d not below TRK_DEPTH %0d", hid, HID_LIMIT);
      end
    end
  endgenerate

endmodule
