// ehn_rsp_order_tb: Verilator bench of the RSP output's ordering of an ERR behind relays: the
// proof's harness ehn_rsp_order_fv (ehn_ccp_rsp_port with ehn_rsp_order_chk, the property of
// blocks.sby task rsp_order, here as concurrent SVA; the harness's assumptions are checked as
// assertions). Random tracker responses (RSPH_ERR one in three), relays and ingress
// responses, each writer holding valid and data until ready as the channel rules require,
// payloads reduced as in the proof (txnid bit 0 random, the other fields zero); a random
// hrsp_ready; the ghost chooses an RSPH_ERR write at random; one reset under traffic.
// A failing assertion stops the simulation with an error. Seed: +verilator+seed+N; length:
// CYCLES. Build: verilator --binary --assert --top-module ehn_rsp_order_tb -f rsp_order_tb.f
// (paths from the repository's root).

module ehn_rsp_order_tb;
  `include "ehn_defs.vh"

  localparam CYCLES = 40000;
  localparam HRSP_W = CCP_RSP_OPC_W + CCP_TXN_W + CCP_HID_W + CCP_GRANT_W + CCP_ACK_W;
  localparam LOW_W = HRSP_W - CCP_RSP_OPC_W - CCP_TXN_W;  // hid, grant, ack count

  reg                  clk = 1'b0;
  reg                  rst_n = 1'b0;
  integer              cyc = 0;

  reg                  trk_valid;
  reg     [HRSP_W-1:0] trk_data;
  reg                  rly_valid;
  reg     [HRSP_W-1:0] rly_data;
  reg                  irsp_valid;
  reg     [HRSP_W-1:0] irsp_data;
  reg                  hrsp_ready;
  reg                  pick;

  always #1 clk = !clk;

  ehn_rsp_order_fv u_fv (
    .clk         (clk),
    .rst_n       (rst_n),
    .f_pick_i    (pick),
    .trk_valid_i (trk_valid),
    .trk_data_i  (trk_data),
    .rly_valid_i (rly_valid),
    .rly_data_i  (rly_data),
    .irsp_valid_i(irsp_valid),
    .irsp_data_i (irsp_data),
    .hrsp_ready_i(hrsp_ready)
  );

  // A payload of the opcode and a random txnid bit 0.
  function automatic [HRSP_W-1:0] pay(input [CCP_RSP_OPC_W-1:0] opc);
    pay = {opc, {(CCP_TXN_W - 1) {1'b0}}, 1'($urandom), {LOW_W{1'b0}}};
  endfunction

  // Transfers at the rising edge; inputs change at the falling edge, and a writer whose offer
  // was not taken keeps it.
  reg trk_took = 1'b0;
  reg rly_took = 1'b0;
  reg irsp_took = 1'b0;
  always @(posedge clk) begin
    trk_took  <= trk_valid && u_fv.trk_ready;
    rly_took  <= rly_valid && u_fv.rly_ready;
    irsp_took <= irsp_valid && u_fv.irsp_ready;
  end

  always @(negedge clk) begin
    cyc   <= cyc + 1;
    rst_n <= !((cyc < 2) || (cyc == CYCLES / 2));
    if (!trk_valid || trk_took) begin
      trk_valid <= $urandom_range(0, 2) == 0;
      trk_data  <= pay(($urandom_range(0, 2) == 0) ? RSPH_ERR : RSPH_PUT_ACK);
    end
    if (!rly_valid || rly_took) begin
      rly_valid <= $urandom_range(0, 1) == 0;
      rly_data  <= pay(RSPH_INV_ACK);
    end
    if (!irsp_valid || irsp_took) begin
      irsp_valid <= $urandom_range(0, 3) == 0;
      irsp_data  <= pay(RSPH_RETRY);
    end
    hrsp_ready <= $urandom_range(0, 2) != 0;
    pick       <= $urandom_range(0, 1) == 0;
    if (cyc == CYCLES) begin
      $display("ehn_rsp_order_tb: %0d cycles done", CYCLES);
      $finish;
    end
  end

  initial begin
    trk_valid  = 1'b0;
    trk_data   = {HRSP_W{1'b0}};
    rly_valid  = 1'b0;
    rly_data   = {HRSP_W{1'b0}};
    irsp_valid = 1'b0;
    irsp_data  = {HRSP_W{1'b0}};
    hrsp_ready = 1'b0;
    pick       = 1'b0;
  end

endmodule
