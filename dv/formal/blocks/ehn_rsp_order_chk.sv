// ehn_rsp_order_chk: ordering of an ERR behind relays at one coherent port's RSP output
// (ehn_ccp_rsp_port; doc/coherent_port.rst, Error response and ordering rule 10): a
// tracker-queue entry whose opcode is RSPH_ERR leaves on hrsp only after every relay that was
// written into the relay queue before that entry was written into the tracker queue (a relay
// written in the same cycle is not before it). Stated at the module's ports with a ghost:
// f_pick_i chooses one RSPH_ERR write into the tracker queue (nondeterministically in the
// proof, at random in the bench); the ghost then counts the tracker entries ahead of it and
// the relays written before it that are still queued, both taken off as trk_pop_o and
// rly_pop_o report departures (one cycle after the transfer). When the chosen entry's
// trk_pop_o comes, no such relay may be left; after that the ghost may choose again.
// Concurrent SVA for simulation (Verilator --assert, ehn_rsp_order_tb.sv); with FORMAL defined
// the same property is an immediate assertion in a clocked block, the form that Yosys/sby
// proves (blocks.sby, task rsp_order).
// Checks start at the first rising clk that samples rst_n low (chk_rst_seen_q).
// Latency: none (checker only). Handshakes: observes the tracker and relay writes.

module ehn_rsp_order_chk (
  clk,
  rst_n,
  f_pick_i,
  trk_valid_i,
  trk_ready_i,
  trk_opcode_i,
  trk_pop_i,
  rly_valid_i,
  rly_ready_i,
  rly_pop_i
);

  `include "ehn_defs.vh"

  localparam CW = $clog2(CCP_HRSP_Q_DEPTH + 1) + 1;

  input wire clk;
  input wire rst_n;
  input wire f_pick_i;  // ghost choice: this cycle's RSPH_ERR write is the one followed
  input wire trk_valid_i;
  input wire trk_ready_i;
  input wire [CCP_RSP_OPC_W-1:0] trk_opcode_i;
  input wire trk_pop_i;  // trk_pop_o: a tracker entry left in the previous cycle
  input wire rly_valid_i;
  input wire rly_ready_i;
  input wire rly_pop_i;  // rly_pop_o: a relay left in the previous cycle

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

  wire          chk_trk_wr = trk_valid_i && trk_ready_i;
  wire          chk_rly_wr = rly_valid_i && rly_ready_i;
  // Written minus reported departures; a departure is reported one cycle after it, so the
  // occupancy in this cycle also takes off this cycle's report.
  reg  [CW-1:0] chk_trk_cnt_q;
  reg  [CW-1:0] chk_rly_cnt_q;
  wire [CW-1:0] chk_trk_occ = chk_trk_cnt_q - {{(CW - 1) {1'b0}}, trk_pop_i};
  wire [CW-1:0] chk_rly_occ = chk_rly_cnt_q - {{(CW - 1) {1'b0}}, rly_pop_i};

  reg           chk_armed_q;
  reg  [CW-1:0] chk_ahead_q;  // tracker entries ahead of the chosen ERR, not yet gone
  reg  [CW-1:0] chk_before_q;  // relays written before it, not yet gone
  wire          chk_arm = !chk_armed_q && chk_trk_wr && trk_opcode_i == RSPH_ERR && f_pick_i;
  wire          chk_leave = chk_armed_q && trk_pop_i && chk_ahead_q == {CW{1'b0}};
  wire          chk_order_ok = !chk_leave || chk_before_q == {CW{1'b0}};

  always @(posedge clk) begin
    if (chk_off) begin
      chk_trk_cnt_q <= {CW{1'b0}};
      chk_rly_cnt_q <= {CW{1'b0}};
      chk_armed_q   <= 1'b0;
      chk_ahead_q   <= {CW{1'b0}};
      chk_before_q  <= {CW{1'b0}};
    end else begin
      chk_trk_cnt_q <= chk_trk_occ + {{(CW - 1) {1'b0}}, chk_trk_wr};
      chk_rly_cnt_q <= chk_rly_occ + {{(CW - 1) {1'b0}}, chk_rly_wr};
      if (chk_arm) begin
        chk_armed_q  <= 1'b1;
        chk_ahead_q  <= chk_trk_occ;
        chk_before_q <= chk_rly_occ;
      end else if (chk_armed_q) begin
        chk_armed_q <= !chk_leave;
        if (trk_pop_i && chk_ahead_q != {CW{1'b0}}) begin
          chk_ahead_q <= chk_ahead_q - 1'b1;
        end
        if (rly_pop_i && chk_before_q != {CW{1'b0}}) begin
          chk_before_q <= chk_before_q - 1'b1;
        end
      end
    end
  end

`ifndef FORMAL
  rsp_err_after_relays :
  assert property (@(posedge clk) disable iff (chk_off) chk_order_ok)
  else
    $error(
        "ehn_rsp_order_chk: RSPH_ERR left before %0d relay(s) written ahead of it", chk_before_q
    );

  rsp_err_behind_relay_cov :
  cover property (@(posedge clk) disable iff (chk_off) chk_leave && chk_order_ok
                  && chk_rly_cnt_q == {CW{1'b0}} && chk_ahead_q == {CW{1'b0}});

  rsp_err_armed_with_relays_cov :
  cover property (@(posedge clk) disable iff (chk_off) chk_arm && chk_rly_occ != {CW{1'b0}});
`else
  always @(posedge clk) begin
    if (!chk_off) begin
      rsp_err_after_relays_f : assert (chk_order_ok);
    end
  end
`endif

endmodule
