// ehn_snp_q: the snoop queue of one coherent port and its SNP link (doc/units/snoop.rst).
// A push (one snoop: opcode, tracker entry, line) is written into an ehn_fifo of DEPTH
// entries; the FIFO output is the SNP link: opcode, hid (the entry, zero-extended to
// CCP_HID_W), addr = {line, 6'b0} and the even parity bit over {opcode, hid, addr}, computed
// at the output from the stored fields.
// room_o (combinational, registered by the caller) is high when the queue, after this cycle's
// push, still has RESERVE free entries; pops are not counted, so it never overstates the room.
// Latency: a push in cycle t is valid on the link in cycle t+1 when the queue was empty.
// Handshakes: push_i is an event; the caller guarantees room (push_ready_o is the FIFO's
// not-full, for the bound checker). The SNP link is valid/ready; valid and payload are held
// until ready. Ordering: first in, first out.

module ehn_snp_q (
  clk,
  rst_n,
  push_i,
  push_ready_o,
  push_opcode_i,
  push_trk_i,
  push_line_i,
  room_o,
  snp_valid_o,
  snp_ready_i,
  snp_opcode_o,
  snp_hid_o,
  snp_addr_o,
  snp_par_o
);

  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter DEPTH = 16;  // queue entries
  parameter RESERVE = 5;  // free entries that room_o guarantees

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam HID_PAD_W = CCP_HID_W - TRK_W;
  // Queue entry, least significant first: {opcode, trk, line}
  localparam ENT_LINE_LSB = 0;
  localparam ENT_TRK_LSB = ENT_LINE_LSB + LINE_W;
  localparam ENT_OPC_LSB = ENT_TRK_LSB + TRK_W;
  localparam ENT_W = ENT_OPC_LSB + CCP_SNP_OPC_W;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LIMIT_I = DEPTH - RESERVE;
  localparam [CNT_W-1:0] LIMIT = LIMIT_I[CNT_W-1:0];  // most entries stored with room_o high
  localparam PAR_W = CCP_SNP_OPC_W + CCP_HID_W + PA_W;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Push (event)
  input wire push_i;
  output wire push_ready_o;
  input wire [CCP_SNP_OPC_W-1:0] push_opcode_i;
  input wire [TRK_W-1:0] push_trk_i;
  input wire [LINE_W-1:0] push_line_i;
  // Room for RESERVE more pushes after this cycle's push
  output wire room_o;
  // SNP link, home to client
  output wire snp_valid_o;
  input wire snp_ready_i;
  output wire [CCP_SNP_OPC_W-1:0] snp_opcode_o;
  output wire [CCP_HID_W-1:0] snp_hid_o;
  output wire [PA_W-1:0] snp_addr_o;
  output wire snp_par_o;

  generate
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_snp_q: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_snp_q: PA_W must be 32 to 52");
    end
    if (RESERVE < 1 || DEPTH <= RESERVE) begin : g_bad_depth
      $error("ehn_snp_q: DEPTH must be larger than RESERVE, RESERVE at least 1");
    end
  endgenerate

  wire [ENT_W-1:0] sq_in_data;
  wire [ENT_W-1:0] sq_out_data;
  wire [CNT_W-1:0] sq_count;
  wire [TRK_W-1:0] sq_out_trk;

  assign sq_in_data = {push_opcode_i, push_trk_i, push_line_i};

  ehn_fifo #(
    .WIDTH(ENT_W),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (push_i),
    .in_ready_o (push_ready_o),
    .in_data_i  (sq_in_data),
    .out_valid_o(snp_valid_o),
    .out_ready_i(snp_ready_i),
    .out_data_o (sq_out_data),
    .count_o    (sq_count)
  );

  // count + push <= LIMIT, without an adder.
  assign room_o       = (sq_count < LIMIT) | ((sq_count == LIMIT) & ~push_i);

  assign sq_out_trk   = sq_out_data[ENT_TRK_LSB+:TRK_W];
  assign snp_opcode_o = sq_out_data[ENT_OPC_LSB+:CCP_SNP_OPC_W];
  assign snp_addr_o   = {sq_out_data[ENT_LINE_LSB+:LINE_W], {EHN_LINE_OFF_W{1'b0}}};

  generate
    if (HID_PAD_W > 0) begin : g_hid_pad
      assign snp_hid_o = {{HID_PAD_W{1'b0}}, sq_out_trk};
    end else begin : g_hid
      assign snp_hid_o = sq_out_trk;
    end
  endgenerate

  ehn_parity #(
    .WIDTH(PAR_W)
  ) u_par (
    .data_i({snp_opcode_o, snp_hid_o, snp_addr_o}),
    .par_o (snp_par_o)
  );

endmodule
