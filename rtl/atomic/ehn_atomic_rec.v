// ehn_atomic_rec: record store of the atomic unit, one record per tracker entry.
// Capture: in the cycle of op_valid_i the write-data slot (op_wd_port_o / op_wd_slot_o, read
// combinationally by the ingress) returns the WR_DATA line; the operand word (beat addr[5],
// 64-bit lane addr[4:3]) and the swap word (the other beat, same lane) are selected one-hot
// and registered with the record fields and the slot's poison. In the next cycle the record is
// written into the record RAM (ehn_ram_2p) at op_trk and the slot is released (op_rel_*).
// Read: rd_en_i reads entry rd_trk_i; rec_o holds the record from the next cycle on until the
// next read (the RAM output in its first cycle, then a hold register loaded from it), so a
// waiting reader never reads the RAM again.
// A read of an entry in the cycle its record is written returns undefined data: the tracker
// sends op_* before the entry's lookup, so no data of the entry arrives that early.
// Latency: capture in t, record readable by a read in t+2 or later; release pulse in t+1.
// Handshakes: none (op_* is an event and always taken; the RAM has its own write port).

module ehn_atomic_rec (
  clk,
  rst_n,
  op_valid_i,
  op_trk_i,
  op_port_i,
  op_txnid_i,
  op_addr_i,
  op_aop_i,
  op_asize_i,
  op_slot_i,
  op_wd_port_o,
  op_wd_slot_o,
  op_wd_data_i,
  op_wd_poison_i,
  op_rel_valid_o,
  op_rel_port_o,
  op_rel_slot_o,
  rd_en_i,
  rd_trk_i,
  rec_o
);

  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52

  `include "ehn_defs.vh"
  `include "ehn_atomic_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Operand capture (tracker, event)
  input wire op_valid_i;
  input wire [TRK_W-1:0] op_trk_i;
  input wire [CCP_PORT_W-1:0] op_port_i;
  input wire [CCP_TXN_W-1:0] op_txnid_i;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PA_W-1:0] op_addr_i;  // bits 1:0 not used: the word is aligned to its size
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CCP_AOP_W-1:0] op_aop_i;
  input wire [CCP_ASIZE_W-1:0] op_asize_i;
  input wire [CCP_WD_SLOT_W-1:0] op_slot_i;
  // Write-data slot read and release (ingress)
  output wire [CCP_PORT_W-1:0] op_wd_port_o;
  output wire [CCP_WD_SLOT_W-1:0] op_wd_slot_o;
  input wire [EHN_LINE_W-1:0] op_wd_data_i;
  input wire op_wd_poison_i;
  output wire op_rel_valid_o;
  output wire [CCP_PORT_W-1:0] op_rel_port_o;
  output wire [CCP_WD_SLOT_W-1:0] op_rel_slot_o;
  // Record read (operand stage)
  input wire rd_en_i;
  input wire [TRK_W-1:0] rd_trk_i;
  output wire [AREC_W-1:0] rec_o;

  // -------------------------------------------------------------------------
  // Capture: operand and swap words selected from the slot's line
  // -------------------------------------------------------------------------
  wire [       2:0] rec_lane_opnd;  // word index of the operand: {addr[5], addr[4:3]}
  wire [       2:0] rec_lane_swap;  // the same lane of the other beat
  wire [       7:0] rec_opnd_oh;
  wire [       7:0] rec_swap_oh;
  wire [      63:0] rec_opnd;
  wire [      63:0] rec_swap;
  wire [AREC_W-1:0] rec_cap_d;

  assign op_wd_port_o  = op_port_i;
  assign op_wd_slot_o  = op_slot_i;

  assign rec_lane_opnd = op_addr_i[5:3];
  assign rec_lane_swap = {~op_addr_i[5], op_addr_i[4:3]};

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_lane_oh
      localparam [2:0] LANE = k;
      assign rec_opnd_oh[k] = (rec_lane_opnd == LANE);
      assign rec_swap_oh[k] = (rec_lane_swap == LANE);
    end
  endgenerate

  ehn_atomic_wsel u_sel_opnd (
    .sel_i (rec_opnd_oh),
    .line_i(op_wd_data_i),
    .word_o(rec_opnd)
  );

  ehn_atomic_wsel u_sel_swap (
    .sel_i (rec_swap_oh),
    .line_i(op_wd_data_i),
    .word_o(rec_swap)
  );

  assign rec_cap_d = {
    op_addr_i[PA_W-1:EHN_LINE_OFF_W],
    op_addr_i[5:2],
    op_aop_i,
    op_asize_i,
    op_port_i,
    op_txnid_i,
    rec_opnd,
    rec_swap,
    op_wd_poison_i
  };

  // Capture register: control reset, datapath with enable.
  reg                     rec_cap_valid_q;
  reg [        TRK_W-1:0] rec_cap_trk_q;
  reg [   CCP_PORT_W-1:0] rec_cap_port_q;
  reg [CCP_WD_SLOT_W-1:0] rec_cap_slot_q;
  reg [       AREC_W-1:0] rec_cap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_cap_valid_q <= 1'b0;
    end else begin
      rec_cap_valid_q <= op_valid_i;
    end
  end

  always @(posedge clk) begin
    if (op_valid_i) begin
      rec_cap_trk_q  <= op_trk_i;
      rec_cap_port_q <= op_port_i;
      rec_cap_slot_q <= op_slot_i;
      rec_cap_q      <= rec_cap_d;
    end
  end

  assign op_rel_valid_o = rec_cap_valid_q;
  assign op_rel_port_o  = rec_cap_port_q;
  assign op_rel_slot_o  = rec_cap_slot_q;

  // -------------------------------------------------------------------------
  // Record RAM and the hold register of its read
  // -------------------------------------------------------------------------
  wire [AREC_W-1:0] rec_ram_rd;
  reg               rec_fresh_q;  // rec_ram_rd holds the last read's record in this cycle
  reg  [AREC_W-1:0] rec_hold_q;

  ehn_ram_2p #(
    .DEPTH(TRK_DEPTH),
    .WIDTH(AREC_W)
  ) u_ram (
    .clk      (clk),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_trk_i),
    .rd_data_o(rec_ram_rd),
    .wr_en_i  (rec_cap_valid_q),
    .wr_addr_i(rec_cap_trk_q),
    .wr_data_i(rec_cap_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_fresh_q <= 1'b0;
    end else begin
      rec_fresh_q <= rd_en_i;
    end
  end

  always @(posedge clk) begin
    if (rec_fresh_q) begin
      rec_hold_q <= rec_ram_rd;
    end
  end

  assign rec_o = rec_fresh_q ? rec_ram_rd : rec_hold_q;

endmodule
