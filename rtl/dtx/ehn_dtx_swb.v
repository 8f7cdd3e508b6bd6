// ehn_dtx_swb: memory write-back of forwarded dirty lines in direct transfer.
// Per forwarded-data stream, beat 0 of a line to be written is kept (lo register) when it
// leaves the stream head; beat 1 waits at the head until its DAT side is done, then requests
// the write-back path. A round-robin arbiter (ehn_rr_arb) reserves the path for one stream
// (reservation register: stream and entry); in the next cycle in which the output register is
// free, the line {head beat, lo beat}, its poison and its address (looked up in the routing
// table by the reserved entry) are loaded into the swb output register and beat 1 leaves.
// A stream with a line in the reservation or output register holds its next last beat, so
// per stream at most one line is finished per cycle (fwd_done stays one pulse per cycle).
// Latency: a request in cycle c is reserved in c+1 and on swb_valid_o in c+2 with free output.
// Handshakes: swb_* valid/ready, registered; wb_done_valid_o pulses (combinational) in the
// cycle of the swb handshake, for the stream whose line it was.

module ehn_dtx_swb (
  clk,
  rst_n,
  hd_valid_i,
  hd_beat_i,
  hd_wb_i,
  hd_dat_ok_i,
  hd_go_i,
  hd_trk_i,
  hd_data_i,
  hd_poison_i,
  hold_o,
  ln_trk_o,
  ln_line_i,
  swb_valid_o,
  swb_ready_i,
  swb_trk_o,
  swb_line_o,
  swb_data_o,
  swb_poison_o,
  wb_done_valid_o,
  wb_done_trk_o
);

  parameter N_CCP = 8;  // forwarded-data streams, 1 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam IDX_W = (N_CCP > 1) ? $clog2(N_CCP) : 1;
  localparam integer LAST_BEAT_I = EHN_BEATS - 1;
  localparam [EHN_BEAT_IDX_W-1:0] LAST_BEAT = LAST_BEAT_I[EHN_BEAT_IDX_W-1:0];

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Heads of the forwarded-data stream registers
  input wire [N_CCP-1:0] hd_valid_i;
  input wire [N_CCP*EHN_BEAT_IDX_W-1:0] hd_beat_i;
  input wire [N_CCP-1:0] hd_wb_i;
  input wire [N_CCP-1:0] hd_dat_ok_i;
  input wire [N_CCP-1:0] hd_go_i;
  input wire [N_CCP*TRK_W-1:0] hd_trk_i;
  input wire [N_CCP*EHN_BEAT_W-1:0] hd_data_i;
  input wire [N_CCP-1:0] hd_poison_i;
  // The head of a stream may not leave in this cycle
  output wire [N_CCP-1:0] hold_o;
  // Line address lookup in the routing table
  output wire [TRK_W-1:0] ln_trk_o;
  input wire [LINE_W-1:0] ln_line_i;
  // Memory write-back to the memory interface (registered)
  output wire swb_valid_o;
  input wire swb_ready_i;
  output wire [TRK_W-1:0] swb_trk_o;
  output wire [LINE_W-1:0] swb_line_o;
  output wire [EHN_LINE_W-1:0] swb_data_o;
  output wire swb_poison_o;
  // A stream's line was taken by the memory interface in this cycle
  output wire [N_CCP-1:0] wb_done_valid_o;
  output wire [TRK_W-1:0] wb_done_trk_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_dtx_swb: N_CCP must be 1 to 16");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_swb: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_dtx_swb: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Registers of the path: reservation (stream, entry) and output
  // -------------------------------------------------------------------------
  reg                   wb_pre_valid_q;
  reg                   wb_pre_valid_d;
  reg  [     N_CCP-1:0] wb_pre_oh_q;
  reg  [     TRK_W-1:0] wb_pre_trk_q;
  reg                   wb_out_valid_q;
  reg                   wb_out_valid_d;
  reg  [     N_CCP-1:0] wb_out_oh_q;
  reg  [     TRK_W-1:0] wb_out_trk_q;
  reg  [    LINE_W-1:0] wb_out_line_q;
  reg  [EHN_LINE_W-1:0] wb_out_data_q;
  reg                   wb_out_poison_q;
  wire                  wb_out_free;
  wire                  wb_out_ld;
  wire                  wb_pre_free;
  wire                  wb_pre_ld;
  wire [     N_CCP-1:0] wb_mine;
  wire [     N_CCP-1:0] wb_req;
  wire [     N_CCP-1:0] wb_gnt;

  assign wb_out_free = ~wb_out_valid_q | swb_ready_i;
  assign wb_out_ld = wb_pre_valid_q & wb_out_free;
  assign wb_pre_free = ~wb_pre_valid_q | wb_out_free;
  // A stream has a line in the path (reserved, or waiting for the memory interface).
  assign wb_mine     = ({N_CCP{wb_pre_valid_q}} & wb_pre_oh_q) |
                       ({N_CCP{wb_out_valid_q}} & wb_out_oh_q);

  // -------------------------------------------------------------------------
  // Per stream: lo beat, request and hold
  // -------------------------------------------------------------------------
  wire [N_CCP*EHN_BEAT_W-1:0] wb_lo_data;
  wire [           N_CCP-1:0] wb_lo_poison;

  genvar strm;
  generate
    for (strm = 0; strm < N_CCP; strm = strm + 1) begin : g_strm
      reg  [EHN_BEAT_W-1:0] lo_data_q;
      reg                   lo_poison_q;
      wire                  last;
      wire                  lo_ld;

      assign last  = (hd_beat_i[strm*EHN_BEAT_IDX_W+:EHN_BEAT_IDX_W] == LAST_BEAT);
      assign lo_ld = hd_go_i[strm] & ~last & hd_wb_i[strm];

      // Beat 0 is kept until beat 1 has been loaded into the output register with it.
      always @(posedge clk) begin
        if (lo_ld) begin
          lo_data_q   <= hd_data_i[strm*EHN_BEAT_W+:EHN_BEAT_W];
          lo_poison_q <= hd_poison_i[strm];
        end
      end

      // Only registered conditions: the request has no path from the DAT links.
      assign wb_req[strm] = hd_valid_i[strm] & last & hd_wb_i[strm] & hd_dat_ok_i[strm] &
                            ~wb_mine[strm];
      // A last beat to be written leaves only into the output register; any other last beat
      // waits while a line of its stream is in the path.
      assign hold_o[strm] = hd_valid_i[strm] & last &
                            (hd_wb_i[strm] ? ~(wb_out_ld & wb_pre_oh_q[strm]) : wb_mine[strm]);
      assign wb_lo_data[strm*EHN_BEAT_W+:EHN_BEAT_W] = lo_data_q;
      assign wb_lo_poison[strm] = lo_poison_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Arbitration and reservation
  // -------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] wb_gnt_idx;  // the one-hot grant is used
  /* verilator lint_on UNUSEDSIGNAL */

  assign wb_pre_ld = wb_pre_free & |wb_req;

  ehn_rr_arb #(
    .N(N_CCP)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (wb_req),
    .take_i   (wb_pre_ld),
    .gnt_o    (wb_gnt),
    .gnt_idx_o(wb_gnt_idx)
  );

  reg     [     TRK_W-1:0] wb_sel_trk;
  reg     [EHN_BEAT_W-1:0] wb_sel_hi;
  reg     [EHN_BEAT_W-1:0] wb_sel_lo;
  reg                      wb_sel_poison;
  integer                  sel;

  // One-hot AND-OR selects: the granted entry, and the reserved stream's two beats.
  always @* begin
    wb_sel_trk    = {TRK_W{1'b0}};
    wb_sel_hi     = {EHN_BEAT_W{1'b0}};
    wb_sel_lo     = {EHN_BEAT_W{1'b0}};
    wb_sel_poison = 1'b0;
    for (sel = 0; sel < N_CCP; sel = sel + 1) begin
      wb_sel_trk = wb_sel_trk | ({TRK_W{wb_gnt[sel]}} & hd_trk_i[sel*TRK_W+:TRK_W]);
      wb_sel_hi     = wb_sel_hi |
                      ({EHN_BEAT_W{wb_pre_oh_q[sel]}} & hd_data_i[sel*EHN_BEAT_W+:EHN_BEAT_W]);
      wb_sel_lo     = wb_sel_lo |
                      ({EHN_BEAT_W{wb_pre_oh_q[sel]}} & wb_lo_data[sel*EHN_BEAT_W+:EHN_BEAT_W]);
      wb_sel_poison = wb_sel_poison | (wb_pre_oh_q[sel] & (hd_poison_i[sel] | wb_lo_poison[sel]));
    end
  end

  always @* begin
    wb_pre_valid_d = wb_pre_valid_q;
    if (wb_pre_ld) begin
      wb_pre_valid_d = 1'b1;
    end else if (wb_out_free) begin
      wb_pre_valid_d = 1'b0;
    end
  end

  always @* begin
    wb_out_valid_d = wb_out_valid_q;
    if (wb_out_ld) begin
      wb_out_valid_d = 1'b1;
    end else if (swb_ready_i) begin
      wb_out_valid_d = 1'b0;
    end
  end

  // The one-hot stream selects are control state (they qualify the holds): reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_pre_valid_q <= 1'b0;
      wb_pre_oh_q    <= {N_CCP{1'b0}};
      wb_out_valid_q <= 1'b0;
      wb_out_oh_q    <= {N_CCP{1'b0}};
    end else begin
      wb_pre_valid_q <= wb_pre_valid_d;
      wb_out_valid_q <= wb_out_valid_d;
      if (wb_pre_ld) begin
        wb_pre_oh_q <= wb_gnt;
      end
      if (wb_out_ld) begin
        wb_out_oh_q <= wb_pre_oh_q;
      end
    end
  end

  always @(posedge clk) begin
    if (wb_pre_ld) begin
      wb_pre_trk_q <= wb_sel_trk;
    end
  end

  // The address comes from the table by the registered reservation (TRK_DEPTH:1 select).
  assign ln_trk_o = wb_pre_trk_q;

  always @(posedge clk) begin
    if (wb_out_ld) begin
      wb_out_trk_q    <= wb_pre_trk_q;
      wb_out_line_q   <= ln_line_i;
      wb_out_data_q   <= {wb_sel_hi, wb_sel_lo};
      wb_out_poison_q <= wb_sel_poison;
    end
  end

  assign swb_valid_o     = wb_out_valid_q;
  assign swb_trk_o       = wb_out_trk_q;
  assign swb_line_o      = wb_out_line_q;
  assign swb_data_o      = wb_out_data_q;
  assign swb_poison_o    = wb_out_poison_q;

  assign wb_done_valid_o = {N_CCP{wb_out_valid_q & swb_ready_i}} & wb_out_oh_q;
  assign wb_done_trk_o   = wb_out_trk_q;

endmodule
