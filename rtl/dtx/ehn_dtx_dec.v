// ehn_dtx_dec: decided-line register of the forwarded-data lane in direct transfer. Takes an
// assembled line with its entry, its routing decision (route, destination fields) and a
// caller-defined side field, and holds it formatted as its two beats will appear on the DAT
// link (ehn_dtx_word: data parity per lane, control parity and hid).
// The destination is held one-hot over ehn_dtx_fmt's destinations (all zeros when the line is
// not routed).
// Latency: a line taken in cycle c is at the output in c+1.
// Handshakes: in_valid_i/in_ready_o; in_ready_o = register empty or leave_i (the owner's
// combinational "the held line leaves in this cycle"). No reset on the datapath.

module ehn_dtx_dec (
  clk,
  rst_n,
  in_valid_i,
  in_ready_o,
  in_trk_i,
  in_line_i,
  in_route_i,
  in_info_i,
  in_side_i,
  out_valid_o,
  out_route_o,
  out_dest_o,
  out_trk_o,
  out_word_o,
  out_side_o,
  leave_i
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter SIDE_W = 1;  // caller's side field, carried unchanged

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam N_DST = N_CCP + N_IOP + 1;  // destinations: coherent, I/O, atomic

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Line and its decision
  input wire in_valid_i;
  output wire in_ready_o;
  input wire [$clog2(TRK_DEPTH)-1:0] in_trk_i;
  input wire [DTX_RL_W-1:0] in_line_i;
  input wire in_route_i;
  input wire [DTX_INFO_W-1:0] in_info_i;
  input wire [SIDE_W-1:0] in_side_i;
  // Held line
  output wire out_valid_o;
  output wire out_route_o;
  output wire [N_DST-1:0] out_dest_o;  // one-hot destination, zero if not routed
  output wire [$clog2(TRK_DEPTH)-1:0] out_trk_o;
  output wire [DTX_Q_W-1:0] out_word_o;  // the queue word
  output wire [SIDE_W-1:0] out_side_o;
  input wire leave_i;

  localparam TRK_W = $clog2(TRK_DEPTH);

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_dtx_dec: N_CCP must be 1 to 16");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_dec: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Formatting: destination one-hot and parities, in parallel with the caller's lookup
  // -------------------------------------------------------------------------
  wire [  N_DST-1:0] dc_in_dest;
  wire [DTX_Q_W-1:0] dc_in_word;

  ehn_dtx_word #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_word (
    .trk_i  (in_trk_i),
    .line_i (in_line_i),
    .route_i(in_route_i),
    .info_i (in_info_i),
    .dest_o (dc_in_dest),
    .word_o (dc_in_word)
  );

  // -------------------------------------------------------------------------
  // Register
  // -------------------------------------------------------------------------
  reg                valid_q;
  reg                valid_d;
  reg                route_q;
  reg  [  N_DST-1:0] dest_q;
  reg  [  TRK_W-1:0] trk_q;
  reg  [DTX_Q_W-1:0] word_q;
  reg  [ SIDE_W-1:0] side_q;
  wire               dc_load;

  assign in_ready_o = ~valid_q | leave_i;
  assign dc_load    = in_valid_i & in_ready_o;

  always @* begin
    valid_d = valid_q;
    if (dc_load) begin
      valid_d = 1'b1;
    end else if (leave_i) begin
      valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always @(posedge clk) begin
    if (dc_load) begin
      route_q <= in_route_i;
      dest_q  <= dc_in_dest;
      trk_q   <= in_trk_i;
      word_q  <= dc_in_word;
      side_q  <= in_side_i;
    end
  end

  assign out_valid_o = valid_q;
  assign out_route_o = route_q;
  assign out_dest_o  = dest_q;
  assign out_trk_o   = trk_q;
  assign out_word_o  = word_q;
  assign out_side_o  = side_q;

endmodule
