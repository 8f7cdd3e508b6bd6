// ehn_ing_wdata: client-to-home DAT intake of one coherent port.
// WR_DATA beats fill one of CCP_WD_SLOTS line slots (data, byte enables, poison, txnid):
// beat 0 claims the lowest free slot and records its id, beat 1 (same id) completes it and
// pushes the slot index into the completed-slot queue, whose head (index and txnid) the port's
// head request pairs with by txnid. A slot is busy from its claim until a release input frees
// it. DATC_SNP_CLEAN / DATC_SNP_DIRTY beats leave unchanged on the snoop-data stream through
// one register stage (ehn_pipe_reg). A beat with bad data or control parity is kept, marked
// poisoned and pulses flt_parity_o; opcode 3, a WR_DATA beat out of order, a beat 0 with id
// bit 6 set or no free slot, and a beat 1 whose id is not its beat 0's are dropped and pulse
// flt_illegal_o. Recovery: an open line whose beat 1 has not come for 3 ticks of tick_i
// (not counted while dat_hold_i) is abandoned, its slot freed (tmo_o); while flush_i WR_DATA
// beats are taken and dropped without a fault and the open line is abandoned.
// Latency: a slot completed by beat 1 in cycle t is at the completed-slot head in t+1; a
// snoop-data beat taken in t is on snp_dat_valid_o in t+1. Two combinational slot read
// ports: rd_* (memory interface) and op_rd_* (the atomic unit's operand capture).
// Handshakes: DAT and snoop data are valid/ready; cdat ready is always high for WR_DATA and
// opcode 3 and follows the snoop-data register for SNP data. rel_i is an event (no ready).

module ehn_ing_wdata (
  clk,
  rst_n,
  ccp_cdat_valid_i,
  ccp_cdat_ready_o,
  ccp_cdat_opcode_i,
  ccp_cdat_id_i,
  ccp_cdat_beat_i,
  ccp_cdat_data_i,
  ccp_cdat_be_i,
  ccp_cdat_poison_i,
  ccp_cdat_dpar_i,
  ccp_cdat_cpar_i,
  snp_dat_valid_o,
  snp_dat_ready_i,
  snp_dat_opcode_o,
  snp_dat_hid_o,
  snp_dat_beat_o,
  snp_dat_data_o,
  snp_dat_poison_o,
  cslot_valid_o,
  cslot_pop_i,
  cslot_idx_o,
  cslot_id_o,
  cslot_idok_o,
  rd_slot_i,
  rd_data_o,
  rd_be_o,
  rd_poison_o,
  op_rd_slot_i,
  op_rd_data_o,
  op_rd_poison_o,
  rel_i,
  tick_i,
  flush_i,
  dat_hold_i,
  tmo_o,
  open_o,
  idle_o,
  flt_parity_o,
  flt_illegal_o
);

  `include "ehn_defs.vh"

  localparam HALF_W = EHN_BEAT_W;  // data bits written per beat
  localparam HALF_BE_W = EHN_BEAT_BE_W;  // byte enables written per beat
  // Fields covered by cpar
  localparam CPAR_W = CCP_DAT_OPC_W + CCP_HID_W + EHN_BEAT_IDX_W + EHN_BEAT_BE_W + 1;
  // Snoop-data register: {opcode, hid, beat, data, poison}
  localparam SNP_W = CCP_DAT_OPC_W + CCP_HID_W + EHN_BEAT_IDX_W + EHN_BEAT_W + 1;
  localparam CS_CNT_W = $clog2(CCP_WD_SLOTS + 1);
  localparam [CCP_DAT_OPC_W-1:0] DATC_ILLEGAL = 2'd3;

  generate
    if (CCP_WD_SLOTS < 2 || (1 << CCP_WD_SLOT_W) != CCP_WD_SLOTS) begin : g_bad_slots
      $error(
          "ehn_ing_wdata: CCP_WD_SLOTS must be a power of 2 (2 or more), CCP_WD_SLOT_W its log2"
      );
    end
  endgenerate

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // DAT link of this port, client to home
  input wire ccp_cdat_valid_i;
  output wire ccp_cdat_ready_o;
  input wire [CCP_DAT_OPC_W-1:0] ccp_cdat_opcode_i;
  input wire [CCP_HID_W-1:0] ccp_cdat_id_i;
  input wire [EHN_BEAT_IDX_W-1:0] ccp_cdat_beat_i;
  input wire [EHN_BEAT_W-1:0] ccp_cdat_data_i;
  input wire [EHN_BEAT_BE_W-1:0] ccp_cdat_be_i;
  input wire ccp_cdat_poison_i;
  input wire [EHN_DAT_PAR_W-1:0] ccp_cdat_dpar_i;
  input wire ccp_cdat_cpar_i;
  // Snoop data out (to snoop collection)
  output wire snp_dat_valid_o;
  input wire snp_dat_ready_i;
  output wire [CCP_DAT_OPC_W-1:0] snp_dat_opcode_o;
  output wire [CCP_HID_W-1:0] snp_dat_hid_o;
  output wire [EHN_BEAT_IDX_W-1:0] snp_dat_beat_o;
  output wire [EHN_BEAT_W-1:0] snp_dat_data_o;
  output wire snp_dat_poison_o;
  // Completed slots, in WR_DATA order, to the requests with data
  output wire cslot_valid_o;
  input wire cslot_pop_i;
  output wire [CCP_WD_SLOT_W-1:0] cslot_idx_o;
  output wire [CCP_TXN_W-1:0] cslot_id_o;  // txnid of the head slot's line
  output wire cslot_idok_o;  // that line's beat 0 passed its control parity (id trusted)
  // Slot read port (combinational) and release (one bit per slot)
  input wire [CCP_WD_SLOT_W-1:0] rd_slot_i;
  output wire [EHN_LINE_W-1:0] rd_data_o;
  output wire [EHN_LINE_BE_W-1:0] rd_be_o;
  output wire rd_poison_o;
  // Second slot read port, for the atomic unit's operand capture (combinational)
  input wire [CCP_WD_SLOT_W-1:0] op_rd_slot_i;
  output wire [EHN_LINE_W-1:0] op_rd_data_o;
  output wire op_rd_poison_o;
  input wire [CCP_WD_SLOTS-1:0] rel_i;
  // Recovery: time base, port cleared (level), a beat of the port waits on its link; an open
  // line abandoned past its bound (event); no slot busy and no line open (registered)
  input wire tick_i;
  input wire flush_i;
  input wire dat_hold_i;
  output wire tmo_o;
  output wire open_o;  // a line is open (beat 1 expected), registered
  output wire idle_o;
  // Fault events of the handshake cycle
  output wire flt_parity_o;
  output wire flt_illegal_o;

  // -------------------------------------------------------------------------
  // Cycle 0: decode and parity of the beat on the link
  // -------------------------------------------------------------------------
  wire                     wd_snp_in_ready;
  wire                     wd_is_wr_s0;
  wire                     wd_is_snp_s0;
  wire                     wd_is_bad_opc_s0;
  wire                     wd_take_s0;
  wire [EHN_DAT_PAR_W-1:0] wd_dpar_calc_s0;
  wire                     wd_cpar_calc_s0;
  wire                     wd_par_err_s0;
  wire                     wd_poison_s0;

  assign wd_is_wr_s0 = ccp_cdat_opcode_i == DATC_WR_DATA;
  assign wd_is_snp_s0     = (ccp_cdat_opcode_i == DATC_SNP_CLEAN) ||
                            (ccp_cdat_opcode_i == DATC_SNP_DIRTY);
  assign wd_is_bad_opc_s0 = ccp_cdat_opcode_i == DATC_ILLEGAL;

  // WR_DATA and opcode 3 are always taken (snoop data shares the link and must not wait
  // behind them); SNP data waits for the snoop-data register.
  assign ccp_cdat_ready_o = !wd_is_snp_s0 || wd_snp_in_ready;
  assign wd_take_s0 = ccp_cdat_valid_i && ccp_cdat_ready_o;

  genvar lane;
  generate
    for (lane = 0; lane < EHN_DAT_PAR_W; lane = lane + 1) begin : g_dpar
      ehn_parity #(
        .WIDTH(EHN_DAT_LANE_W)
      ) u_dpar (
        .data_i(ccp_cdat_data_i[lane*EHN_DAT_LANE_W+:EHN_DAT_LANE_W]),
        .par_o (wd_dpar_calc_s0[lane])
      );
    end
  endgenerate

  ehn_parity #(
    .WIDTH(CPAR_W)
  ) u_cpar (
    .data_i({ccp_cdat_opcode_i, ccp_cdat_id_i, ccp_cdat_beat_i, ccp_cdat_be_i, ccp_cdat_poison_i}),
    .par_o (wd_cpar_calc_s0)
  );

  assign wd_par_err_s0 = (wd_dpar_calc_s0 != ccp_cdat_dpar_i) ||
                         (wd_cpar_calc_s0 != ccp_cdat_cpar_i);
  assign wd_poison_s0 = ccp_cdat_poison_i || wd_par_err_s0;

  // -------------------------------------------------------------------------
  // WR_DATA beat order and slot claim
  // -------------------------------------------------------------------------
  // The fill state says beat 1 of a line is expected next; fill_drop says that line found no
  // free slot (or had id bit 6 set) at beat 0 and its beat 1 is dropped too; fill_id is the
  // id its beat 1 must carry.
  reg                      wd_fill_act_q;
  reg                      wd_fill_act_d;
  reg                      wd_fill_drop_q;
  reg                      wd_fill_drop_d;
  reg  [CCP_WD_SLOT_W-1:0] wd_fill_slot_q;
  reg  [CCP_WD_SLOT_W-1:0] wd_fill_slot_d;
  reg  [    CCP_HID_W-1:0] wd_fill_id_q;
  reg  [    CCP_HID_W-1:0] wd_fill_id_d;
  wire                     wd_id_bad_s0;
  wire                     wd_id_diff_s0;
  reg  [ CCP_WD_SLOTS-1:0] wd_busy_q;
  reg  [ CCP_WD_SLOTS-1:0] wd_busy_d;
  wire                     wd_beat0_s0;
  wire                     wd_beat1_s0;
  wire                     wd_order_err_s0;
  wire                     wd_free_any_s0;
  wire [CCP_WD_SLOT_W-1:0] wd_free_idx_s0;
  wire                     wd_claim_s0;
  wire                     wd_no_slot_s0;
  wire                     wd_complete_s0;
  wire                     wd_cs_in_ready;
  wire [     CS_CNT_W-1:0] wd_cs_count;

  // While the port is cleared WR_DATA beats are taken and dropped: no claim, no fault.
  assign wd_beat0_s0 = wd_take_s0 && wd_is_wr_s0 && !ccp_cdat_beat_i[0] && !flush_i;
  assign wd_beat1_s0 = wd_take_s0 && wd_is_wr_s0 && ccp_cdat_beat_i[0] && !flush_i;
  // Beat 0 while beat 1 is expected, beat 1 with no line open, or beat 1 with another id than
  // its beat 0: dropped, state kept (the open line keeps waiting for its own beat 1).
  assign wd_id_diff_s0 = ccp_cdat_id_i != wd_fill_id_q;
  assign wd_order_err_s0 = (wd_beat0_s0 && wd_fill_act_q) || (wd_beat1_s0 && !wd_fill_act_q) ||
                           (wd_beat1_s0 && wd_fill_act_q && wd_id_diff_s0);
  // WR_DATA carries {0, txnid}: a beat 0 with bit 6 set drops its line.
  assign wd_id_bad_s0 = ccp_cdat_id_i[CCP_HID_W-1];

  // Lowest free slot. A slot released in this cycle is free from the next cycle on: a
  // legal client cannot send the line that needs it before the answer that follows the
  // release has reached it.
  ehn_prio_enc #(
    .N(CCP_WD_SLOTS)
  ) u_free_enc (
    .req_i  (~wd_busy_q),
    .valid_o(wd_free_any_s0),
    .idx_o  (wd_free_idx_s0)
  );

  assign wd_claim_s0    = wd_beat0_s0 && !wd_fill_act_q && wd_free_any_s0 && !wd_id_bad_s0;
  assign wd_no_slot_s0  = wd_beat0_s0 && !wd_fill_act_q && (!wd_free_any_s0 || wd_id_bad_s0);
  assign wd_complete_s0 = wd_beat1_s0 && wd_fill_act_q && !wd_id_diff_s0 && !wd_fill_drop_q;

  // Open-line age: zero while no line is open, advanced by the ticks in which no beat waits
  // on the link (a stream of wrong beats does not hold it). At AGE_END, or while the port is
  // cleared, the line is abandoned, except in the cycle its beat 1 is taken.
  wire       wd_fill_late;
  wire       wd_abandon;
  wire [1:0] wd_unused_age;

  assign wd_abandon = wd_fill_act_q && (flush_i || wd_fill_late) && !wd_beat1_s0;

  ehn_ing_age u_fill_age (
    .clk  (clk),
    .rst_n(rst_n),
    .clr_i(!wd_fill_act_q || wd_abandon),
    .adv_i(tick_i && !dat_hold_i),
    .age_o(wd_unused_age),
    .end_o(wd_fill_late)
  );

  always @* begin
    wd_fill_act_d  = wd_fill_act_q;
    wd_fill_drop_d = wd_fill_drop_q;
    wd_fill_slot_d = wd_fill_slot_q;
    wd_fill_id_d   = wd_fill_id_q;
    if (wd_abandon) begin
      wd_fill_act_d  = 1'b0;
      wd_fill_drop_d = 1'b0;
    end else if (wd_beat0_s0 && !wd_fill_act_q) begin
      wd_fill_act_d  = 1'b1;
      wd_fill_drop_d = !wd_free_any_s0 || wd_id_bad_s0;
      wd_fill_slot_d = wd_free_idx_s0;
      wd_fill_id_d   = ccp_cdat_id_i;
    end else if (wd_beat1_s0 && wd_fill_act_q && !wd_id_diff_s0) begin
      wd_fill_act_d  = 1'b0;
      wd_fill_drop_d = 1'b0;
    end
  end

  // Busy from the claim at beat 0 to the release; the claimed slot was free, so a claim and
  // a release never name the same slot in one cycle.
  integer slot_b;

  // An abandoned line frees its claimed slot (not in the completed-slot queue, not
  // admitted: no release input names it).
  always @* begin
    wd_busy_d = wd_busy_q & ~rel_i;
    for (slot_b = 0; slot_b < CCP_WD_SLOTS; slot_b = slot_b + 1) begin
      if (wd_claim_s0 && (wd_free_idx_s0 == slot_b[CCP_WD_SLOT_W-1:0])) begin
        wd_busy_d[slot_b] = 1'b1;
      end
      if (wd_abandon && !wd_fill_drop_q && (wd_fill_slot_q == slot_b[CCP_WD_SLOT_W-1:0])) begin
        wd_busy_d[slot_b] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_fill_act_q  <= 1'b0;
      wd_fill_drop_q <= 1'b0;
      wd_fill_slot_q <= {CCP_WD_SLOT_W{1'b0}};
      wd_fill_id_q   <= {CCP_HID_W{1'b0}};
      wd_busy_q      <= {CCP_WD_SLOTS{1'b0}};
    end else begin
      wd_fill_act_q  <= wd_fill_act_d;
      wd_fill_drop_q <= wd_fill_drop_d;
      wd_fill_slot_q <= wd_fill_slot_d;
      wd_fill_id_q   <= wd_fill_id_d;
      wd_busy_q      <= wd_busy_d;
    end
  end

  assign tmo_o  = wd_abandon && !flush_i;
  assign open_o = wd_fill_act_q;
  assign idle_o = !wd_fill_act_q && !(|wd_busy_q);

  // Completed slots in WR_DATA order. An index is in the queue only while its slot is busy,
  // so the queue (CCP_WD_SLOTS deep) is never full when a slot completes.
  ehn_fifo #(
    .WIDTH(CCP_WD_SLOT_W),
    .DEPTH(CCP_WD_SLOTS)
  ) u_cslot_q (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (wd_complete_s0),
    .in_ready_o (wd_cs_in_ready),
    .in_data_i  (wd_fill_slot_q),
    .out_valid_o(cslot_valid_o),
    .out_ready_i(cslot_pop_i),
    .out_data_o (cslot_idx_o),
    .count_o    (wd_cs_count)
  );

  wire wd_unused_cs;
  assign wd_unused_cs = wd_cs_in_ready ^ (^wd_cs_count);

  // -------------------------------------------------------------------------
  // Slot storage: datapath registers with enables, no reset
  // -------------------------------------------------------------------------
  wire [   CCP_WD_SLOTS*EHN_LINE_W-1:0] wd_slot_data;
  wire [CCP_WD_SLOTS*EHN_LINE_BE_W-1:0] wd_slot_be;
  wire [              CCP_WD_SLOTS-1:0] wd_slot_poison;
  wire [    CCP_WD_SLOTS*CCP_TXN_W-1:0] wd_slot_id;
  wire [              CCP_WD_SLOTS-1:0] wd_slot_idok;

  genvar slot;
  generate
    for (slot = 0; slot < CCP_WD_SLOTS; slot = slot + 1) begin : g_slot
      reg  [   HALF_W-1:0] lo_data_q;
      reg  [   HALF_W-1:0] hi_data_q;
      reg  [HALF_BE_W-1:0] lo_be_q;
      reg  [HALF_BE_W-1:0] hi_be_q;
      reg                  lo_poison_q;
      reg                  hi_poison_q;
      reg  [CCP_TXN_W-1:0] id_q;
      reg                  idok_q;
      wire                 wr_lo;
      wire                 wr_hi;

      assign wr_lo = wd_claim_s0 && (wd_free_idx_s0 == slot);
      assign wr_hi = wd_complete_s0 && (wd_fill_slot_q == slot);

      always @(posedge clk) begin
        if (wr_lo) begin
          lo_data_q   <= ccp_cdat_data_i;
          lo_be_q     <= ccp_cdat_be_i;
          lo_poison_q <= wd_poison_s0;
          id_q        <= ccp_cdat_id_i[CCP_TXN_W-1:0];
          idok_q      <= wd_cpar_calc_s0 == ccp_cdat_cpar_i;
        end
      end

      always @(posedge clk) begin
        if (wr_hi) begin
          hi_data_q   <= ccp_cdat_data_i;
          hi_be_q     <= ccp_cdat_be_i;
          hi_poison_q <= wd_poison_s0;
        end
      end

      assign wd_slot_data[slot*EHN_LINE_W+:EHN_LINE_W]     = {hi_data_q, lo_data_q};
      assign wd_slot_be[slot*EHN_LINE_BE_W+:EHN_LINE_BE_W] = {hi_be_q, lo_be_q};
      assign wd_slot_poison[slot]                          = lo_poison_q || hi_poison_q;
      assign wd_slot_id[slot*CCP_TXN_W+:CCP_TXN_W]         = id_q;
      assign wd_slot_idok[slot]                            = idok_q;
    end
  endgenerate

  // Slot reads: one-hot AND-OR selects, the one-hots decoded as (idx == slot).
  reg     [   EHN_LINE_W-1:0] wd_rd_data;
  reg     [EHN_LINE_BE_W-1:0] wd_rd_be;
  reg                         wd_rd_poison;
  reg     [   EHN_LINE_W-1:0] wd_op_data;
  reg                         wd_op_poison;
  reg     [    CCP_TXN_W-1:0] wd_cs_id;
  reg                         wd_cs_idok;
  reg                         wd_rd_hit;
  reg                         wd_op_hit;
  reg                         wd_cs_hit;
  integer                     slot_r;

  always @* begin
    wd_rd_data   = {EHN_LINE_W{1'b0}};
    wd_rd_be     = {EHN_LINE_BE_W{1'b0}};
    wd_rd_poison = 1'b0;
    wd_op_data   = {EHN_LINE_W{1'b0}};
    wd_op_poison = 1'b0;
    wd_cs_id     = {CCP_TXN_W{1'b0}};
    wd_cs_idok   = 1'b0;
    for (slot_r = 0; slot_r < CCP_WD_SLOTS; slot_r = slot_r + 1) begin
      wd_rd_hit = rd_slot_i == slot_r[CCP_WD_SLOT_W-1:0];
      wd_op_hit = op_rd_slot_i == slot_r[CCP_WD_SLOT_W-1:0];
      wd_cs_hit = cslot_idx_o == slot_r[CCP_WD_SLOT_W-1:0];
      wd_rd_data   = wd_rd_data |
                     ({EHN_LINE_W{wd_rd_hit}} & wd_slot_data[slot_r*EHN_LINE_W+:EHN_LINE_W]);
      wd_rd_be     = wd_rd_be |
                     ({EHN_LINE_BE_W{wd_rd_hit}} &
                      wd_slot_be[slot_r*EHN_LINE_BE_W+:EHN_LINE_BE_W]);
      wd_rd_poison = wd_rd_poison | (wd_rd_hit & wd_slot_poison[slot_r]);
      wd_op_data   = wd_op_data |
                     ({EHN_LINE_W{wd_op_hit}} & wd_slot_data[slot_r*EHN_LINE_W+:EHN_LINE_W]);
      wd_op_poison = wd_op_poison | (wd_op_hit & wd_slot_poison[slot_r]);
      wd_cs_id = wd_cs_id | ({CCP_TXN_W{wd_cs_hit}} & wd_slot_id[slot_r*CCP_TXN_W+:CCP_TXN_W]);
      wd_cs_idok = wd_cs_idok | (wd_cs_hit & wd_slot_idok[slot_r]);
    end
  end

  assign rd_data_o      = wd_rd_data;
  assign rd_be_o        = wd_rd_be;
  assign rd_poison_o    = wd_rd_poison;
  assign op_rd_data_o   = wd_op_data;
  assign op_rd_poison_o = wd_op_poison;
  assign cslot_id_o     = wd_cs_id;
  assign cslot_idok_o   = wd_cs_idok;

  // -------------------------------------------------------------------------
  // Snoop data: one register stage, payload unchanged apart from poison
  // -------------------------------------------------------------------------
  wire [SNP_W-1:0] wd_snp_out;

  ehn_pipe_reg #(
    .WIDTH(SNP_W)
  ) u_snp_reg (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid_i(ccp_cdat_valid_i && wd_is_snp_s0),
    .in_ready_o(wd_snp_in_ready),
    .in_data_i({ccp_cdat_opcode_i, ccp_cdat_id_i, ccp_cdat_beat_i, ccp_cdat_data_i, wd_poison_s0}),
    .out_valid_o(snp_dat_valid_o),
    .out_ready_i(snp_dat_ready_i),
    .out_data_o(wd_snp_out)
  );

  assign {snp_dat_opcode_o, snp_dat_hid_o, snp_dat_beat_o, snp_dat_data_o,
          snp_dat_poison_o} = wd_snp_out;

  // -------------------------------------------------------------------------
  // Fault events. A rule break counts as illegal only when the control parity is good;
  // with bad parity the fields cannot be trusted and the beat reports a parity fault.
  // -------------------------------------------------------------------------
  wire wd_rule_err_s0;

  assign wd_rule_err_s0 = (wd_take_s0 && wd_is_bad_opc_s0) || wd_order_err_s0 || wd_no_slot_s0;
  assign flt_parity_o   = wd_take_s0 && wd_par_err_s0;
  assign flt_illegal_o  = wd_rule_err_s0 && (wd_cpar_calc_s0 == ccp_cdat_cpar_i);

endmodule
