// ehn_dtx_dq: destination line slot and link of one port (a coherent port's home-to-client
// DAT link, or an I/O port's line stream with out_ready_i tied high).
// N_SRC line sources (the memory streams, the forwarded-data lane, its park, the old-line
// return) request the port with registered requests; ehn_dtx_sel grants one while the slot
// has room (empty, or its beat 1 is taken in this cycle) and selects its line for the slot.
// The link sends the slot's beat 0, then beat 1 (a registered beat index), so a line's beats
// are contiguous and the link runs at one beat per cycle. room_o (registered) tells the
// streams' picks that a line offered two cycles later will find room while the link
// moves. While drop_i is high (an isolated port) the slot discards, at one beat per cycle, a
// line that the link has not been offered; a line whose beat has been offered (valid high in
// an earlier cycle) completes on the link under the link's rules (valid and payload held until
// taken, beat 1 after beat 0), and the link is idle after it. live_o marks a line's first
// cycle on the link (its beat 0 offered): from then on it completes, isolated or not.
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
  room_o,
  drop_i,
  live_o,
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

  parameter N_SRC = 3;  // line sources, 2 to 7

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Lines offered by the decided-line registers
  input wire [N_SRC-1:0] req_i;
  input wire [N_SRC*DTX_Q_W-1:0] word_i;
  output wire [N_SRC-1:0] take_o;
  // Registered: the slot is empty, or the link took the beat it was offered in the last cycle
  output wire room_o;
  // Level: the port is isolated; lines not yet offered are discarded at link rate
  input wire drop_i;
  // The held line's beat 0 is on the link for the first time (combinational from registers
  // and drop_i); its hid is out_hid_o
  output wire live_o;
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
    if (N_SRC < 2 || N_SRC > 7) begin : g_bad_n_src
      $error("ehn_dtx_dq: N_SRC must be 2 to 7");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Source choice and slot write
  // -------------------------------------------------------------------------
  wire               dq_room;
  wire               dq_push;
  wire [DTX_Q_W-1:0] dq_sel_word;

  ehn_dtx_sel #(
    .N_SRC(N_SRC)
  ) u_sel (
    .clk   (clk),
    .rst_n (rst_n),
    .req_i (req_i),
    .word_i(word_i),
    .room_i(dq_room),
    .take_o(take_o),
    .push_o(dq_push),
    .word_o(dq_sel_word)
  );

  // -------------------------------------------------------------------------
  // Line slot and DAT link: beat 0, then beat 1; a new line is written in the cycle the
  // held line's beat 1 is taken
  // -------------------------------------------------------------------------
  reg                dq_valid_q;
  reg                dq_valid_d;
  reg  [DTX_Q_W-1:0] dq_hd;
  reg                dq_beat_q;
  reg                dq_beat_d;
  reg                dq_rdy_q;
  reg                dq_live_q;  // the held line has been offered on the link
  wire               dq_drop;  // the held line is discarded (isolated, never offered)
  wire               dq_hs;
  wire               dq_go;  // the held beat leaves: taken by the link, or discarded
  wire               dq_pop;

  assign dq_drop = drop_i & ~dq_live_q;
  assign dq_go   = out_ready_i | dq_drop;
  assign dq_hs   = dq_valid_q & dq_go;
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
      dq_rdy_q   <= 1'b0;
      dq_live_q  <= 1'b0;
    end else begin
      dq_valid_q <= dq_valid_d;
      dq_beat_q  <= dq_beat_d;
      dq_rdy_q   <= dq_go;
      // Offered in this cycle (valid on the link) and not leaving: the rest of the line, from
      // this beat on, stays on the link whatever drop_i does.
      dq_live_q  <= (dq_live_q | out_valid_o) & ~dq_pop;
    end
  end

  always @(posedge clk) begin
    if (dq_push) begin
      dq_hd <= dq_sel_word;
    end
  end

  wire [DTX_QB_W-1:0] dq_beat_word = dq_beat_q ? dq_hd[DTX_Q_B1_LSB+:DTX_QB_W] :
                                                 dq_hd[DTX_Q_B0_LSB+:DTX_QB_W];

  // Room for the memory streams' pick (the table uses it as it is): a line picked on it is
  // offered two cycles later, for one cycle. A slot that is empty, or holds a line on a link
  // that took its last offered beat, then has room unless the link stops or another source
  // placed a line meanwhile; a line that finds no room goes back to its stream and is picked
  // again. A stopped link stops the picks for it (room_o low while it holds a line).
  assign room_o        = ~dq_valid_q | dq_rdy_q;

  assign out_valid_o   = dq_valid_q & ~dq_drop;
  assign live_o        = out_valid_o & ~dq_live_q & ~dq_beat_q;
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
