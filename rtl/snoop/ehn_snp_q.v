// ehn_snp_q: the snoop queue of one coherent port and its SNP link (doc/units/snoop.rst).
// Holds DEPTH snoops (opcode, tracker entry, line): DEPTH = TRK_DEPTH, one per tracker entry,
// as an entry's collection has at most one snoop per port outstanding; so a push is refused
// only when snoops of entries completed by a timeout are still queued (push_ready_o low).
// empty_o: nothing held (the snoop unit ends an isolated port's unanswered snoops with it).
// A push goes straight into a three-entry output queue (ehn_fifo) when nothing waits in the
// RAM (ehn_ram_2p, DEPTH words) and the output queue has room; otherwise into the RAM, whose
// oldest word is read into the output queue while it is sure to have room when the word
// arrives. So snoops leave in push order, one per cycle while the link takes them.
// The output queue's head is the SNP link: opcode, hid (the entry, zero-extended to
// CCP_HID_W), addr = {line, 6'b0} and the even parity bit over {opcode, hid, addr}.
// Latency: a push in cycle t is valid on the link in t+1 when the queue was empty; through
// the RAM, two cycles more. Handshakes: push_i is an event, made only while push_ready_o
// (registered state only); the SNP link is valid/ready, valid and payload held until ready.

module ehn_snp_q (
  clk,
  rst_n,
  push_i,
  push_ready_o,
  push_opcode_i,
  push_trk_i,
  push_line_i,
  snp_valid_o,
  snp_ready_i,
  snp_opcode_o,
  snp_hid_o,
  snp_addr_o,
  snp_par_o,
  empty_o
);

  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52

  `include "ehn_defs.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam HID_PAD_W = CCP_HID_W - TRK_W;
  localparam DEPTH = TRK_DEPTH;  // RAM words: one snoop per tracker entry
  localparam RAM_CNT_W = TRK_W + 1;
  localparam [RAM_CNT_W-1:0] RAM_FULL = DEPTH[RAM_CNT_W-1:0];
  localparam OUTQ_DEPTH = 3;  // one word arriving from the RAM, two for a full-rate link
  localparam OUTQ_CNT_W = $clog2(OUTQ_DEPTH + 1);
  // Queue entry, least significant first: {opcode, trk, line}
  localparam ENT_LINE_LSB = 0;
  localparam ENT_TRK_LSB = ENT_LINE_LSB + LINE_W;
  localparam ENT_OPC_LSB = ENT_TRK_LSB + TRK_W;
  localparam ENT_W = ENT_OPC_LSB + CCP_SNP_OPC_W;
  localparam PAR_W = CCP_SNP_OPC_W + CCP_HID_W + PA_W;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Push (event, only while push_ready_o)
  input wire push_i;
  output wire push_ready_o;
  input wire [CCP_SNP_OPC_W-1:0] push_opcode_i;
  input wire [TRK_W-1:0] push_trk_i;
  input wire [LINE_W-1:0] push_line_i;
  // SNP link, home to client
  output wire snp_valid_o;
  input wire snp_ready_i;
  output wire [CCP_SNP_OPC_W-1:0] snp_opcode_o;
  output wire [CCP_HID_W-1:0] snp_hid_o;
  output wire [PA_W-1:0] snp_addr_o;
  output wire snp_par_o;
  // No snoop held: the RAM, the word in flight from it and the output queue are empty
  // (registered state)
  output wire empty_o;

  generate
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_snp_q: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_snp_q: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Push: straight to the output queue, or into the RAM behind it
  // -------------------------------------------------------------------------
  wire [     ENT_W-1:0] sq_in_data;
  wire [     ENT_W-1:0] sq_ram_rd_data;
  wire [     ENT_W-1:0] sq_outq_in_data;
  wire [     ENT_W-1:0] sq_out_data;
  wire                  sq_outq_in_ready;
  wire                  sq_outq_in_valid;
  wire [OUTQ_CNT_W-1:0] sq_outq_count;
  wire                  sq_direct_ok;  // a push now goes straight to the output queue
  wire                  sq_push_direct;
  wire                  sq_push_ram;
  wire                  sq_rd_en;
  reg  [ RAM_CNT_W-1:0] sq_ram_cnt_q;  // words in the RAM, not yet read
  reg  [ RAM_CNT_W-1:0] sq_ram_cnt_d;
  reg  [     TRK_W-1:0] sq_wr_ptr_q;
  reg  [     TRK_W-1:0] sq_rd_ptr_q;
  reg                   sq_rd_q;  // a RAM word arrives in this cycle
  wire [     TRK_W-1:0] sq_out_trk;

  assign sq_in_data = {push_opcode_i, push_trk_i, push_line_i};

  // Older words in the RAM or on their way from it go first.
  assign sq_direct_ok = (sq_ram_cnt_q == {RAM_CNT_W{1'b0}}) && !sq_rd_q && sq_outq_in_ready;
  assign push_ready_o = sq_direct_ok || (sq_ram_cnt_q != RAM_FULL);
  assign sq_push_direct = push_i && sq_direct_ok;
  assign sq_push_ram = push_i && !sq_direct_ok;

  // A read now lands next cycle: the output queue holds at most its count plus the word
  // arriving now (pops only free more), so one more fits while that sum is at most 2.
  assign sq_rd_en       = (sq_ram_cnt_q != {RAM_CNT_W{1'b0}}) &&
                          (({1'b0, sq_outq_count} + {{OUTQ_CNT_W{1'b0}}, sq_rd_q}) <=
                           {1'b0, 2'd2});

  always @* begin
    sq_ram_cnt_d = sq_ram_cnt_q;
    if (sq_push_ram && !sq_rd_en) begin
      sq_ram_cnt_d = sq_ram_cnt_q + {{(RAM_CNT_W - 1) {1'b0}}, 1'b1};
    end else if (!sq_push_ram && sq_rd_en) begin
      sq_ram_cnt_d = sq_ram_cnt_q - {{(RAM_CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_ram_cnt_q <= {RAM_CNT_W{1'b0}};
      sq_wr_ptr_q  <= {TRK_W{1'b0}};
      sq_rd_ptr_q  <= {TRK_W{1'b0}};
      sq_rd_q      <= 1'b0;
    end else begin
      sq_ram_cnt_q <= sq_ram_cnt_d;
      sq_rd_q      <= sq_rd_en;
      if (sq_push_ram) begin
        sq_wr_ptr_q <= sq_wr_ptr_q + {{(TRK_W - 1) {1'b0}}, 1'b1};
      end
      if (sq_rd_en) begin
        sq_rd_ptr_q <= sq_rd_ptr_q + {{(TRK_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // The word read is never the one written in the same cycle: a read needs a word counted in
  // the registered count, written in an earlier cycle.
  ehn_ram_2p #(
    .DEPTH(DEPTH),
    .WIDTH(ENT_W)
  ) u_ram (
    .clk      (clk),
    .rd_en_i  (sq_rd_en),
    .rd_addr_i(sq_rd_ptr_q),
    .rd_data_o(sq_ram_rd_data),
    .wr_en_i  (sq_push_ram),
    .wr_addr_i(sq_wr_ptr_q),
    .wr_data_i(sq_in_data)
  );

  // -------------------------------------------------------------------------
  // Output queue: its head is the SNP link
  // -------------------------------------------------------------------------
  assign sq_outq_in_valid = sq_rd_q || sq_push_direct;
  assign sq_outq_in_data  = sq_rd_q ? sq_ram_rd_data : sq_in_data;

  ehn_fifo #(
    .WIDTH(ENT_W),
    .DEPTH(OUTQ_DEPTH)
  ) u_outq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (sq_outq_in_valid),
    .in_ready_o (sq_outq_in_ready),
    .in_data_i  (sq_outq_in_data),
    .out_valid_o(snp_valid_o),
    .out_ready_i(snp_ready_i),
    .out_data_o (sq_out_data),
    .count_o    (sq_outq_count)
  );

  assign empty_o      = (sq_ram_cnt_q == {RAM_CNT_W{1'b0}}) && !sq_rd_q &&
                        (sq_outq_count == {OUTQ_CNT_W{1'b0}});
  assign sq_out_trk = sq_out_data[ENT_TRK_LSB+:TRK_W];
  assign snp_opcode_o = sq_out_data[ENT_OPC_LSB+:CCP_SNP_OPC_W];
  assign snp_addr_o = {sq_out_data[ENT_LINE_LSB+:LINE_W], {EHN_LINE_OFF_W{1'b0}}};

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
