// ehn_dtx_dq: destination line slot and home-to-client DAT link of one coherent port.
// N_SRC line sources (the memory streams, then the forwarded-data lane) request the port with
// registered requests; a round-robin arbiter (ehn_rr_arb) grants one while the slot has room
// (empty, or its beat 1 is taken in this cycle), and the granted line is written through a
// one-hot AND-OR select. The link sends the slot's beat 0, then beat 1 (a registered beat
// index), so a line's beats are contiguous and the link runs at one beat per cycle.
// Latency: a line taken in cycle c (take_o) has its beat 0 on the link in c+1.
// Handshakes: req_i/take_o (take_o is a subset of req_i, at most one bit, and depends on
// out_ready_i); the link is valid/ready, driven from the slot's flops through a 2:1 select
// with a registered control.

module ehn_dtx_dq (
  clk,
  rst_n,
  req_i,
  word_i,
  take_o,
  out_valid_o,
  out_ready_i,
  out_txnid_o,
  out_hid_o,
  out_grant_o,
  out_ack_cnt_o,
  out_beat_o,
  out_data_o,
  out_poison_o,
  out_dpar_o,
  out_cpar_o
);

  parameter N_SRC = 3;  // requesting decided-line registers, 2 to 5

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam IDX_W = $clog2(N_SRC);

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Lines offered by the decided-line registers
  input wire [N_SRC-1:0] req_i;
  input wire [N_SRC*DTX_Q_W-1:0] word_i;
  output wire [N_SRC-1:0] take_o;
  // DAT link, home to client
  output wire out_valid_o;
  input wire out_ready_i;
  output wire [CCP_TXN_W-1:0] out_txnid_o;
  output wire [CCP_HID_W-1:0] out_hid_o;
  output wire [CCP_GRANT_W-1:0] out_grant_o;
  output wire [CCP_ACK_W-1:0] out_ack_cnt_o;
  output wire [EHN_BEAT_IDX_W-1:0] out_beat_o;
  output wire [EHN_BEAT_W-1:0] out_data_o;
  output wire out_poison_o;
  output wire [EHN_DAT_PAR_W-1:0] out_dpar_o;
  output wire out_cpar_o;

  generate
    if (N_SRC < 2 || N_SRC > 5) begin : g_bad_n_src
      $error("ehn_dtx_dq: N_SRC must be 2 to 5");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Arbitration and queue write
  // -------------------------------------------------------------------------
  wire    [  N_SRC-1:0] dq_gnt;
  wire                  dq_room;
  wire                  dq_push;
  reg     [DTX_Q_W-1:0] dq_sel_word;
  integer               sel;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  IDX_W-1:0] dq_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_rr_arb #(
    .N(N_SRC)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (req_i),
    .take_i   (dq_push),
    .gnt_o    (dq_gnt),
    .gnt_idx_o(dq_gnt_idx)
  );

  assign take_o  = dq_gnt & {N_SRC{dq_room}};
  assign dq_push = dq_room & |req_i;

  always @* begin
    dq_sel_word = {DTX_Q_W{1'b0}};
    for (sel = 0; sel < N_SRC; sel = sel + 1) begin
      dq_sel_word = dq_sel_word | ({DTX_Q_W{dq_gnt[sel]}} & word_i[sel*DTX_Q_W+:DTX_Q_W]);
    end
  end

  // -------------------------------------------------------------------------
  // Line slot and DAT link: beat 0, then beat 1; a new line is written in the cycle the
  // held line's beat 1 is taken
  // -------------------------------------------------------------------------
  reg                dq_valid_q;
  reg                dq_valid_d;
  reg  [DTX_Q_W-1:0] dq_hd;
  reg                dq_beat_q;
  reg                dq_beat_d;
  wire               dq_hs;
  wire               dq_pop;

  assign dq_hs   = dq_valid_q & out_ready_i;
  assign dq_pop  = dq_hs & dq_beat_q;
  assign dq_room = ~dq_valid_q | dq_pop;

  always @* begin
    dq_valid_d = dq_valid_q;
    if (dq_push) begin
      dq_valid_d = 1'b1;
    end else if (dq_pop) begin
      dq_valid_d = 1'b0;
    end
  end

  always @* begin
    dq_beat_d = dq_beat_q;
    if (dq_hs) begin
      dq_beat_d = ~dq_beat_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_valid_q <= 1'b0;
      dq_beat_q  <= 1'b0;
    end else begin
      dq_valid_q <= dq_valid_d;
      dq_beat_q  <= dq_beat_d;
    end
  end

  always @(posedge clk) begin
    if (dq_push) begin
      dq_hd <= dq_sel_word;
    end
  end

  wire [DTX_QB_W-1:0] dq_beat_word = dq_beat_q ? dq_hd[DTX_Q_B1_LSB+:DTX_QB_W] :
                                                 dq_hd[DTX_Q_B0_LSB+:DTX_QB_W];

  assign out_valid_o   = dq_valid_q;
  assign out_txnid_o   = dq_hd[DTX_Q_TXN_LSB+:CCP_TXN_W];
  assign out_hid_o     = dq_hd[DTX_Q_HID_LSB+:CCP_HID_W];
  assign out_grant_o   = dq_hd[DTX_Q_GRANT_LSB+:CCP_GRANT_W];
  assign out_ack_cnt_o = dq_hd[DTX_Q_ACK_LSB+:CCP_ACK_W];
  assign out_beat_o    = dq_beat_q;
  assign out_data_o    = dq_beat_word[DTX_QB_DATA_LSB+:EHN_BEAT_W];
  assign out_poison_o  = dq_beat_word[DTX_QB_POISON_B];
  assign out_dpar_o    = dq_beat_word[DTX_QB_DPAR_LSB+:EHN_DAT_PAR_W];
  assign out_cpar_o    = dq_beat_word[DTX_QB_CPAR_B];

endmodule
