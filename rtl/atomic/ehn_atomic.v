// ehn_atomic: far-atomic unit. Takes an ATOMIC's whole line from direct transfer (ln_*) after
// every holder was invalidated, computes the operation on the word at the address with the
// operand captured from the request's write-data slot (ehn_atomic_rec), writes the result line
// to the memory interface (wb_*, all bytes) and returns the old line for the requester's DATA
// (rt_*, GRANT_NONE). Poisoned line or operand: nothing computed, the line written back
// unchanged and poisoned, the old line returned poisoned. Illegal aop: line written back
// unchanged, old line returned poisoned. CAS without a match: line written back unchanged.
// Pipeline: operand stage P1 (line register, record, old-word select, extension, byte mask),
// ALU input register P2, ALU output register P3 (and the result merge), then a write-back
// buffer and a return buffer (ehn_skid, 2 entries each). The stages move together;
// ln_ready_o is "P3 empty or both buffers have room" (registers).
// Latency: ln_* handshake in t, wb_valid_o and rt_valid_o in t+4, done_valid_o one cycle after
// the wb_* handshake; one line per cycle. Each output leaves in arrival order.
// Handshakes: ln_*, wb_*, rt_* valid/ready; wb_* and rt_* leave independently, each from its
// own buffer. op_*: event, always taken; op_rel_* and done_* registered pulses.

module ehn_atomic (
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
  ln_valid_i,
  ln_ready_o,
  ln_trk_i,
  ln_data_i,
  ln_poison_i,
  wb_valid_o,
  wb_ready_i,
  wb_trk_o,
  wb_line_o,
  wb_data_o,
  wb_poison_o,
  rt_valid_o,
  rt_ready_i,
  rt_trk_o,
  rt_port_o,
  rt_txnid_o,
  rt_data_o,
  rt_poison_o,
  done_valid_o,
  done_trk_o
);

  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52

  `include "ehn_defs.vh"
  `include "ehn_atomic_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam N_AOP = 10;  // AOP_ADD to AOP_UMAX
  localparam [CCP_AOP_W-1:0] AOP_LAST = AOP_UMAX;

  // Fields that travel beside the line from P1 to the output buffer, least significant first:
  // {byte mask, asize, return poison, write-back poison, txnid, port, trk, line address}
  localparam SB_MASK_LSB = 0;
  localparam SB_ASIZE_B = SB_MASK_LSB + EHN_LINE_BE_W;
  localparam SB_RTPSN_B = SB_ASIZE_B + 1;
  localparam SB_WBPSN_B = SB_RTPSN_B + 1;
  localparam SB_TXN_LSB = SB_WBPSN_B + 1;
  localparam SB_PORT_LSB = SB_TXN_LSB + CCP_TXN_W;
  localparam SB_TRK_LSB = SB_PORT_LSB + CCP_PORT_W;
  localparam SB_LINE_LSB = SB_TRK_LSB + TRK_W;
  localparam SB_W = SB_LINE_LSB + LINE_W;

  // Write-back buffer entry, least significant first: {line address, trk, poison, result line}
  localparam WB_DATA_LSB = 0;
  localparam WB_PSN_B = WB_DATA_LSB + EHN_LINE_W;
  localparam WB_TRK_LSB = WB_PSN_B + 1;
  localparam WB_LINE_LSB = WB_TRK_LSB + TRK_W;
  localparam WB_W = WB_LINE_LSB + LINE_W;
  // Return buffer entry, least significant first: {trk, port, txnid, poison, old line}
  localparam RT_OLD_LSB = 0;
  localparam RT_PSN_B = RT_OLD_LSB + EHN_LINE_W;
  localparam RT_TXN_LSB = RT_PSN_B + 1;
  localparam RT_PORT_LSB = RT_TXN_LSB + CCP_TXN_W;
  localparam RT_TRK_LSB = RT_PORT_LSB + CCP_PORT_W;
  localparam RT_W = RT_TRK_LSB + TRK_W;

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Operand capture (tracker, event, at the ATOMIC's admission)
  input wire op_valid_i;
  input wire [TRK_W-1:0] op_trk_i;
  input wire [CCP_PORT_W-1:0] op_port_i;
  input wire [CCP_TXN_W-1:0] op_txnid_i;
  input wire [PA_W-1:0] op_addr_i;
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
  // Line input (direct transfer, valid/ready, a whole line per handshake)
  input wire ln_valid_i;
  output wire ln_ready_o;
  input wire [TRK_W-1:0] ln_trk_i;
  input wire [EHN_LINE_W-1:0] ln_data_i;
  input wire ln_poison_i;
  // Write-back of the result line (memory interface, valid/ready, all bytes written)
  output wire wb_valid_o;
  input wire wb_ready_i;
  output wire [TRK_W-1:0] wb_trk_o;
  output wire [LINE_W-1:0] wb_line_o;
  output wire [EHN_LINE_W-1:0] wb_data_o;
  output wire wb_poison_o;
  // Old-line return (direct transfer, valid/ready; sent as DATA with GRANT_NONE)
  output wire rt_valid_o;
  input wire rt_ready_i;
  output wire [TRK_W-1:0] rt_trk_o;
  output wire [CCP_PORT_W-1:0] rt_port_o;
  output wire [CCP_TXN_W-1:0] rt_txnid_o;
  output wire [EHN_LINE_W-1:0] rt_data_o;
  output wire rt_poison_o;
  // Done (tracker): the result is in the write-back buffer
  output wire done_valid_o;
  output wire [TRK_W-1:0] done_trk_o;

  generate
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_atomic: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_atomic: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Pipeline control: the stages move together
  // -------------------------------------------------------------------------
  reg  at_p1_valid_q;
  reg  at_p2_valid_q;
  reg  at_p3_valid_q;
  wire at_ob_room;  // registered: both output buffers can take a line this cycle
  wire at_adv;  // every stage moves (a stage may move a bubble)
  wire at_ln_hs;

  assign at_adv     = !at_p3_valid_q || at_ob_room;
  assign ln_ready_o = at_adv;
  assign at_ln_hs   = ln_valid_i && at_adv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_p1_valid_q <= 1'b0;
      at_p2_valid_q <= 1'b0;
      at_p3_valid_q <= 1'b0;
    end else if (at_adv) begin
      at_p1_valid_q <= ln_valid_i;
      at_p2_valid_q <= at_p1_valid_q;
      at_p3_valid_q <= at_p2_valid_q;
    end
  end

  // -------------------------------------------------------------------------
  // Record store
  // -------------------------------------------------------------------------
  wire [AREC_W-1:0] at_rec_p1;

  ehn_atomic_rec #(
    .TRK_DEPTH(TRK_DEPTH),
    .PA_W     (PA_W)
  ) u_rec (
    .clk           (clk),
    .rst_n         (rst_n),
    .op_valid_i    (op_valid_i),
    .op_trk_i      (op_trk_i),
    .op_port_i     (op_port_i),
    .op_txnid_i    (op_txnid_i),
    .op_addr_i     (op_addr_i),
    .op_aop_i      (op_aop_i),
    .op_asize_i    (op_asize_i),
    .op_slot_i     (op_slot_i),
    .op_wd_port_o  (op_wd_port_o),
    .op_wd_slot_o  (op_wd_slot_o),
    .op_wd_data_i  (op_wd_data_i),
    .op_wd_poison_i(op_wd_poison_i),
    .op_rel_valid_o(op_rel_valid_o),
    .op_rel_port_o (op_rel_port_o),
    .op_rel_slot_o (op_rel_slot_o),
    .rd_en_i       (at_ln_hs),
    .rd_trk_i      (ln_trk_i),
    .rec_o         (at_rec_p1)
  );

  // -------------------------------------------------------------------------
  // P1: operand stage
  // -------------------------------------------------------------------------
  reg [EHN_LINE_W-1:0] at_line_p1_q;
  reg                  at_poison_p1_q;
  reg [     TRK_W-1:0] at_trk_p1_q;

  always @(posedge clk) begin
    if (at_ln_hs) begin
      at_line_p1_q   <= ln_data_i;
      at_poison_p1_q <= ln_poison_i;
      at_trk_p1_q    <= ln_trk_i;
    end
  end

  wire [   AREC_OFF_W-1:0] at_off_p1;
  wire [    CCP_AOP_W-1:0] at_aop_p1;
  wire                     at_asize64_p1;
  wire [             63:0] at_opnd_p1;
  wire [             63:0] at_swap_p1;
  wire [              7:0] at_lane_oh_p1;
  wire [             63:0] at_old_p1;
  wire [             31:0] at_old32_p1;
  wire [             31:0] at_opnd32_p1;
  wire [             31:0] at_swap32_p1;
  wire                     at_signed_p1;
  wire [             63:0] at_a_p1;
  wire [             63:0] at_b_p1;
  wire [             63:0] at_c_p1;
  wire [        N_AOP-1:0] at_op_oh_p1;
  wire [EHN_LINE_BE_W-1:0] at_mask_p1;
  wire                     at_wbpsn_p1;
  wire                     at_rtpsn_p1;
  wire [         SB_W-1:0] at_sb_p1;

  assign at_off_p1     = at_rec_p1[AREC_OFF_LSB+:AREC_OFF_W];
  assign at_aop_p1     = at_rec_p1[AREC_AOP_LSB+:CCP_AOP_W];
  assign at_asize64_p1 = (at_rec_p1[AREC_ASIZE_B+:CCP_ASIZE_W] == ASIZE_64);
  assign at_opnd_p1    = at_rec_p1[AREC_OPND_LSB+:64];
  assign at_swap_p1    = at_rec_p1[AREC_SWAP_LSB+:64];

  // Old word: the 64-bit lane addr[5:3] of the line, then the 32-bit half addr[2].
  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_lane_oh
      localparam [2:0] LANE = k;
      assign at_lane_oh_p1[k] = (at_off_p1[3:1] == LANE);
    end
  endgenerate

  ehn_atomic_wsel u_sel_old (
    .sel_i (at_lane_oh_p1),
    .line_i(at_line_p1_q),
    .word_o(at_old_p1)
  );

  assign at_old32_p1 = at_off_p1[0] ? at_old_p1[63:32] : at_old_p1[31:0];
  assign at_opnd32_p1 = at_off_p1[0] ? at_opnd_p1[63:32] : at_opnd_p1[31:0];
  assign at_swap32_p1 = at_off_p1[0] ? at_swap_p1[63:32] : at_swap_p1[31:0];

  // 32-bit operands: sign-extended for the signed operations, zero-extended for the others,
  // so that the ALU's 64-bit add, compare and equality give the 32-bit results.
  assign at_signed_p1 = (at_aop_p1 == AOP_SMIN) || (at_aop_p1 == AOP_SMAX);
  assign at_a_p1 = at_asize64_p1 ? at_old_p1 : {{32{at_signed_p1 & at_old32_p1[31]}}, at_old32_p1};
  assign at_b_p1 = at_asize64_p1 ? at_opnd_p1 :
                   {{32{at_signed_p1 & at_opnd32_p1[31]}}, at_opnd32_p1};
  assign at_c_p1 = at_asize64_p1 ? at_swap_p1 : {32'd0, at_swap32_p1};

  generate
    for (k = 0; k < N_AOP; k = k + 1) begin : g_op_oh
      localparam [CCP_AOP_W-1:0] AOP = k;
      assign at_op_oh_p1[k] = (at_aop_p1 == AOP);
    end
  endgenerate

  // Byte mask of the word: bytes 8*addr[5:3] to +7, or 4*addr[5:2] to +3.
  generate
    for (k = 0; k < EHN_LINE_BE_W; k = k + 1) begin : g_mask
      localparam integer LANE_I = k / 8;
      localparam integer WORD32_I = k / 4;
      localparam [2:0] LANE = LANE_I[2:0];
      localparam [AREC_OFF_W-1:0] WORD32 = WORD32_I[AREC_OFF_W-1:0];
      assign at_mask_p1[k] = at_asize64_p1 ? (at_off_p1[3:1] == LANE) : (at_off_p1 == WORD32);
    end
  endgenerate

  // Poison of the line or of the operand: the result is unknown, so it is written poisoned.
  // An illegal aop: nothing is written, the requester gets the old line poisoned.
  assign at_wbpsn_p1 = at_poison_p1_q || at_rec_p1[AREC_POISON_B];
  assign at_rtpsn_p1 = at_wbpsn_p1 || (at_aop_p1 > AOP_LAST);

  assign at_sb_p1 = {
    at_rec_p1[AREC_LINE_LSB+:LINE_W],
    at_trk_p1_q,
    at_rec_p1[AREC_PORT_LSB+:CCP_PORT_W],
    at_rec_p1[AREC_TXN_LSB+:CCP_TXN_W],
    at_wbpsn_p1,
    at_rtpsn_p1,
    at_asize64_p1,
    at_mask_p1
  };

  // -------------------------------------------------------------------------
  // P2, P3: the ALU, with the line and side fields beside its registers
  // -------------------------------------------------------------------------
  wire                  at_ld_p2;
  wire                  at_ld_p3;
  wire [          63:0] at_res_p3;
  wire                  at_write_p3;
  reg  [EHN_LINE_W-1:0] at_line_p2_q;
  reg  [      SB_W-1:0] at_sb_p2_q;
  reg  [EHN_LINE_W-1:0] at_line_p3_q;
  reg  [      SB_W-1:0] at_sb_p3_q;

  assign at_ld_p2 = at_adv && at_p1_valid_q;
  assign at_ld_p3 = at_adv && at_p2_valid_q;

  ehn_atomic_alu u_alu (
    .clk     (clk),
    .ld_in_i (at_ld_p2),
    .a_i     (at_a_p1),
    .b_i     (at_b_p1),
    .c_i     (at_c_p1),
    .op_oh_i (at_op_oh_p1),
    .ld_out_i(at_ld_p3),
    .res_o   (at_res_p3),
    .write_o (at_write_p3)
  );

  always @(posedge clk) begin
    if (at_ld_p2) begin
      at_line_p2_q <= at_line_p1_q;
      at_sb_p2_q   <= at_sb_p1;
    end
  end

  always @(posedge clk) begin
    if (at_ld_p3) begin
      at_line_p3_q <= at_line_p2_q;
      at_sb_p3_q   <= at_sb_p2_q;
    end
  end

  // Result word replicated to 64 bits for ASIZE_32; the mask cleared when nothing is written
  // (CAS without a match, an illegal aop, poison).
  wire [             63:0] at_res64_p3;
  wire                     at_keep_p3;
  wire [EHN_LINE_BE_W-1:0] at_mask_p3;
  reg  [   EHN_LINE_W-1:0] at_wb_data_p3;

  assign at_res64_p3 = at_sb_p3_q[SB_ASIZE_B] ? at_res_p3 : {2{at_res_p3[31:0]}};
  assign at_keep_p3  = !at_write_p3 || at_sb_p3_q[SB_WBPSN_B];
  assign at_mask_p3  = at_sb_p3_q[SB_MASK_LSB+:EHN_LINE_BE_W] & {EHN_LINE_BE_W{!at_keep_p3}};

  // Result merge: byte k takes the result's byte k mod 8 where the mask is set.
  integer b;
  always @* begin
    for (b = 0; b < EHN_LINE_BE_W; b = b + 1) begin
      at_wb_data_p3[8*b+:8] = at_mask_p3[b] ? at_res64_p3[8*(b%8)+:8] : at_line_p3_q[8*b+:8];
    end
  end

  // -------------------------------------------------------------------------
  // Output buffers: the write-back and the old-line return each have their own, so each
  // leaves when its own side takes it (a requester that stops taking its DATA holds only
  // the return buffer; the write-backs of the lines already computed still leave).
  // -------------------------------------------------------------------------
  wire [WB_W-1:0] at_wb_in;
  wire [WB_W-1:0] at_wb;
  wire [RT_W-1:0] at_rt_in;
  wire [RT_W-1:0] at_rt;
  wire            at_wb_room;
  wire            at_rt_room;
  wire            at_wb_hs;

  assign at_ob_room = at_wb_room && at_rt_room;
  assign at_wb_in = {
    at_sb_p3_q[SB_LINE_LSB+:LINE_W],
    at_sb_p3_q[SB_TRK_LSB+:TRK_W],
    at_sb_p3_q[SB_WBPSN_B],
    at_wb_data_p3
  };
  assign at_rt_in = {
    at_sb_p3_q[SB_TRK_LSB+:TRK_W],
    at_sb_p3_q[SB_PORT_LSB+:CCP_PORT_W],
    at_sb_p3_q[SB_TXN_LSB+:CCP_TXN_W],
    at_sb_p3_q[SB_RTPSN_B],
    at_line_p3_q
  };

  // The stages move only when both buffers have room, so a line enters both in one cycle.
  ehn_skid #(
    .WIDTH(WB_W)
  ) u_wb_buf (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (at_p3_valid_q && at_adv),
    .in_ready_o (at_wb_room),
    .in_data_i  (at_wb_in),
    .out_valid_o(wb_valid_o),
    .out_ready_i(wb_ready_i),
    .out_data_o (at_wb)
  );

  ehn_skid #(
    .WIDTH(RT_W)
  ) u_rt_buf (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (at_p3_valid_q && at_adv),
    .in_ready_o (at_rt_room),
    .in_data_i  (at_rt_in),
    .out_valid_o(rt_valid_o),
    .out_ready_i(rt_ready_i),
    .out_data_o (at_rt)
  );

  assign at_wb_hs    = wb_valid_o && wb_ready_i;
  assign wb_data_o   = at_wb[WB_DATA_LSB+:EHN_LINE_W];
  assign wb_poison_o = at_wb[WB_PSN_B];
  assign wb_trk_o    = at_wb[WB_TRK_LSB+:TRK_W];
  assign wb_line_o   = at_wb[WB_LINE_LSB+:LINE_W];

  assign rt_data_o   = at_rt[RT_OLD_LSB+:EHN_LINE_W];
  assign rt_poison_o = at_rt[RT_PSN_B];
  assign rt_txnid_o  = at_rt[RT_TXN_LSB+:CCP_TXN_W];
  assign rt_port_o   = at_rt[RT_PORT_LSB+:CCP_PORT_W];
  assign rt_trk_o    = at_rt[RT_TRK_LSB+:TRK_W];

  // -------------------------------------------------------------------------
  // Done event: one cycle after the write-back handshake
  // -------------------------------------------------------------------------
  reg             at_done_valid_q;
  reg [TRK_W-1:0] at_done_trk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_done_valid_q <= 1'b0;
    end else begin
      at_done_valid_q <= at_wb_hs;
    end
  end

  always @(posedge clk) begin
    if (at_wb_hs) begin
      at_done_trk_q <= wb_trk_o;
    end
  end

  assign done_valid_o = at_done_valid_q;
  assign done_trk_o   = at_done_trk_q;

endmodule
