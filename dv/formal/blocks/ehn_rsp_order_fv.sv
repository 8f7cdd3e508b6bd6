// ehn_rsp_order_fv: proof harness of the RSP output's ordering of an ERR behind relays
// (ehn_ccp_rsp_port with ehn_rsp_order_chk, whose header states the property; blocks.sby,
// task rsp_order). Reset is held low in the first cycle (ehn_fv_reset), then free; the
// tracker, relay and ingress writers follow the channel rules (ehn_fv_channel: valid and data
// held while stalled); the ghost choice, the payloads and hrsp_ready are free in every cycle.
// Latency: none (harness only). Handshakes: drives the module's three inputs and its link.

module ehn_rsp_order_fv (
  clk,
  rst_n,
  f_pick_i,
  trk_valid_i,
  trk_data_i,
  rly_valid_i,
  rly_data_i,
  irsp_valid_i,
  irsp_data_i,
  hrsp_ready_i
);

  `include "ehn_defs.vh"

  localparam HRSP_W = CCP_RSP_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W;

  input wire clk;
  input wire rst_n;
  input wire f_pick_i;
  input wire trk_valid_i;
  input wire [HRSP_W-1:0] trk_data_i;
  input wire rly_valid_i;
  input wire [HRSP_W-1:0] rly_data_i;
  input wire irsp_valid_i;
  input wire [HRSP_W-1:0] irsp_data_i;
  input wire hrsp_ready_i;

  wire              trk_ready;
  wire              trk_pop;
  wire              rly_ready;
  wire              rly_pop;
  wire              irsp_ready;
  wire              irsp_room2;
  wire              irsp_empty;
  wire              hrsp_valid;
  wire [HRSP_W-1:0] hrsp_data;
  wire              hrsp_par;

  ehn_fv_reset u_reset (
    .clk  (clk),
    .rst_n(rst_n)
  );

  ehn_ccp_rsp_port u_dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .trk_valid_i (trk_valid_i),
    .trk_ready_o (trk_ready),
    .trk_data_i  (trk_data_i),
    .trk_pop_o   (trk_pop),
    .rly_pop_o   (rly_pop),
    .rly_valid_i (rly_valid_i),
    .rly_ready_o (rly_ready),
    .rly_data_i  (rly_data_i),
    .irsp_valid_i(irsp_valid_i),
    .irsp_ready_o(irsp_ready),
    .irsp_room2_o(irsp_room2),
    .irsp_empty_o(irsp_empty),
    .irsp_data_i (irsp_data_i),
    .hrsp_valid_o(hrsp_valid),
    .hrsp_ready_i(hrsp_ready_i),
    .hrsp_data_o (hrsp_data),
    .hrsp_par_o  (hrsp_par)
  );

  ehn_rsp_order_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .f_pick_i    (f_pick_i),
    .trk_valid_i (trk_valid_i),
    .trk_ready_i (trk_ready),
    .trk_opcode_i(trk_data_i[HRSP_W-1-:CCP_RSP_OPC_W]),
    .trk_pop_i   (trk_pop),
    .rly_valid_i (rly_valid_i),
    .rly_ready_i (rly_ready),
    .rly_pop_i   (rly_pop)
  );

  ehn_fv_channel #(
    .WIDTH(HRSP_W)
  ) u_trk_rules (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(trk_valid_i),
    .ready_i(trk_ready),
    .data_i (trk_data_i)
  );

  ehn_fv_channel #(
    .WIDTH(HRSP_W)
  ) u_rly_rules (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(rly_valid_i),
    .ready_i(rly_ready),
    .data_i (rly_data_i)
  );

  ehn_fv_channel #(
    .WIDTH(HRSP_W)
  ) u_irsp_rules (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(irsp_valid_i),
    .ready_i(irsp_ready),
    .data_i (irsp_data_i)
  );

  // Data reduction: the ordering depends on no field but the opcode (and, for a merge that
  // compares requests, the txnid); txnid bit 0 keeps two requests apart, and every other bit
  // written is zero, so the proof holds no data it does not need.
  localparam [HRSP_W-1:0] KEEP = {
    {CCP_RSP_OPC_W{1'b1}},
    {(CCP_TXN_W - 1) {1'b0}},
    1'b1,
    {(HRSP_W - CCP_RSP_OPC_W - CCP_TXN_W) {1'b0}}
  };
  always @* begin
    assume ((trk_data_i & ~KEEP) == {HRSP_W{1'b0}});
    assume ((rly_data_i & ~KEEP) == {HRSP_W{1'b0}});
    assume ((irsp_data_i & ~KEEP) == {HRSP_W{1'b0}});
  end

  wire unused_outputs = ^{irsp_room2, irsp_empty, hrsp_valid, hrsp_data, hrsp_par};

endmodule
