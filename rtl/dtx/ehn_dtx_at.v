// ehn_dtx_at: the atomic unit's line input of direct transfer (ln_* of doc/units/atomic.rst).
// N_SRC line sources (the memory streams, the forwarded-data lane, its park) offer lines for
// the atomic unit with registered requests; ehn_dtx_sel grants one while the line register
// has room (empty, or its line is taken in this cycle) and selects its line. The register
// drives ln_*: the entry (from the line's hid), both beats' data and the OR of their poison.
// Latency: a line taken in cycle c (take_o) is on ln_* in c+1.
// Handshakes: req_i/take_o (take_o is a subset of req_i, at most one bit, and depends on
// ln_ready_i); ln_* valid/ready, driven from the register.

module ehn_dtx_at (
  clk,
  rst_n,
  req_i,
  word_i,
  take_o,
  room_o,
  ln_valid_o,
  ln_ready_i,
  ln_trk_o,
  ln_data_o,
  ln_poison_o
);

  parameter N_SRC = 3;  // line sources, 2 to 6
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Lines offered by the sources
  input wire [N_SRC-1:0] req_i;
  input wire [N_SRC*DTX_Q_W-1:0] word_i;
  output wire [N_SRC-1:0] take_o;
  output wire room_o;  // registered: the line register is empty
  // Line to the atomic unit
  output wire ln_valid_o;
  input wire ln_ready_i;
  output wire [TRK_W-1:0] ln_trk_o;
  output wire [EHN_LINE_W-1:0] ln_data_o;
  output wire ln_poison_o;

  generate
    if (N_SRC < 2 || N_SRC > 6) begin : g_bad_n_src
      $error("ehn_dtx_at: N_SRC must be 2 to 6");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_at: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Source choice and register write
  // -------------------------------------------------------------------------
  wire               at_room;
  wire               at_push;
  // The word's parities, grant, ack count and txnid are for a DAT link: not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DTX_Q_W-1:0] at_sel_word;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_dtx_sel #(
    .N_SRC(N_SRC)
  ) u_sel (
    .clk   (clk),
    .rst_n (rst_n),
    .req_i (req_i),
    .word_i(word_i),
    .room_i(at_room),
    .take_o(take_o),
    .push_o(at_push),
    .word_o(at_sel_word)
  );

  // -------------------------------------------------------------------------
  // Line register
  // -------------------------------------------------------------------------
  reg                   at_valid_q;
  reg                   at_valid_d;
  reg  [     TRK_W-1:0] at_trk_q;
  reg  [EHN_LINE_W-1:0] at_data_q;
  reg                   at_poison_q;
  wire                  at_pop;

  assign at_pop  = at_valid_q & ln_ready_i;
  assign at_room = ~at_valid_q | at_pop;

  always @* begin
    at_valid_d = at_valid_q;
    if (at_push) begin
      at_valid_d = 1'b1;
    end else if (at_pop) begin
      at_valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_valid_q <= 1'b0;
    end else begin
      at_valid_q <= at_valid_d;
    end
  end

  always @(posedge clk) begin
    if (at_push) begin
      at_trk_q <= at_sel_word[DTX_Q_HID_LSB+:TRK_W];
      at_data_q <= {
        at_sel_word[DTX_Q_B1_LSB+DTX_QB_DATA_LSB+:EHN_BEAT_W],
        at_sel_word[DTX_Q_B0_LSB+DTX_QB_DATA_LSB+:EHN_BEAT_W]
      };
      at_poison_q <= at_sel_word[DTX_Q_B1_LSB+DTX_QB_POISON_B] |
                     at_sel_word[DTX_Q_B0_LSB+DTX_QB_POISON_B];
    end
  end

  assign room_o      = ~at_valid_q;
  assign ln_valid_o  = at_valid_q;
  assign ln_trk_o    = at_trk_q;
  assign ln_data_o   = at_data_q;
  assign ln_poison_o = at_poison_q;

endmodule
