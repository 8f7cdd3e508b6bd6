// ehn_dtx_mstrm: one memory read-data stream of direct transfer. Beats are routed by their
// entry (md_trk, from RID) and beat index only, so beats of different entries may interleave.
// Every beat is written at its handshake into the beat's park RAM (1R1W, one per beat) at its
// entry's address, its poison into a flop of the entry; beat 1 marks the line complete.
// md_ready_o is constant 1: every entry has its own words. A round-robin arbiter picks a
// complete line whose record is decided and that is dropped or whose destination has room
// (ok_i, from the table); the pick register looks up the record (outside) and reads both RAMs;
// the offer stage offers the line for one cycle and gives it back to the parked set if it is
// not taken (lost to another source, or no room), so a stopped destination never stops the
// stream. A DROP line leaves at once; a timeout of the picked entry (tmo_*) makes it DROP. A
// take commits the line (cmt_valid_o). full_o is the line complete and not yet left: the
// entry's read has arrived, and its memory timer is held stopped (no timeout report of the
// entry is registered from then on, so none reaches the offer stage).
// Latency: beat 1 taken in cycle c: full_o from c+1; with the entry's ok set in c, in the pick
// register from c+1, read in c+1, offered in c+2 (a destination slot with room takes it
// then); a parked line granted in t is offered in t+2.
// Handshakes: md valid/ready (ready constant 1); req_o/take_i as in ehn_dtx_dq (registered
// requests); done_valid_o (combinational) when a line leaves (taken or dropped).

module ehn_dtx_mstrm (
  clk,
  rst_n,
  md_valid_i,
  md_ready_o,
  md_trk_i,
  md_beat_i,
  md_data_i,
  md_poison_i,
  tmo_valid_i,
  tmo_trk_i,
  ok_i,
  lk_oh_o,
  lk_route_i,
  lk_info_i,
  req_o,
  word_o,
  take_i,
  done_valid_o,
  done_trk_o,
  ofr_oh_o,
  cmt_valid_o,
  full_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter N_IOP = 4;  // I/O ports, 1 to 8
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam N_DST = N_CCP + N_IOP + 1;  // destinations: coherent, I/O, atomic

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Memory read data
  input wire md_valid_i;
  output wire md_ready_o;
  input wire [TRK_W-1:0] md_trk_i;
  input wire [EHN_BEAT_IDX_W-1:0] md_beat_i;
  input wire [EHN_BEAT_W-1:0] md_data_i;
  input wire md_poison_i;
  // Timeout of an entry: its line is dropped (a report reaches a line in the pick register at
  // most; none is registered for an entry once its line is complete)
  input wire tmo_valid_i;
  input wire [TRK_W-1:0] tmo_trk_i;
  // Per entry: record decided, and DROP or its destination has room (from the table)
  input wire [TRK_DEPTH-1:0] ok_i;
  // Memory-record lookup of the picked entry, one-hot (combinational, outside)
  output wire [TRK_DEPTH-1:0] lk_oh_o;
  input wire lk_route_i;
  input wire [DTX_INFO_W-1:0] lk_info_i;
  // Offer to the destinations
  output wire [N_DST-1:0] req_o;
  output wire [DTX_Q_W-1:0] word_o;
  input wire take_i;
  // A read's line left (routed into its destination, or dropped)
  output wire done_valid_o;
  output wire [TRK_W-1:0] done_trk_o;
  // The offered line's entry, one-hot (registered; zero when nothing is offered)
  output wire [TRK_DEPTH-1:0] ofr_oh_o;
  // Commit: the offered line is taken by its destination; no timeout drops it from here on
  output wire cmt_valid_o;
  // Per entry: its line is complete and has not left (registered): the read has arrived
  output wire [TRK_DEPTH-1:0] full_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_dtx_mstrm: N_CCP must be 1 to 16");
    end
    if (N_IOP < 1 || N_IOP > 8) begin : g_bad_n_iop
      $error("ehn_dtx_mstrm: N_IOP must be 1 to 8");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_mstrm: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Input: every beat parked by entry
  // -------------------------------------------------------------------------
  wire ms_hs;
  wire ms_lo_hs;
  wire ms_hi_hs;

  assign md_ready_o = 1'b1;
  assign ms_hs      = md_valid_i;
  assign ms_lo_hs   = ms_hs & (md_beat_i == 1'b0);
  assign ms_hi_hs   = ms_hs & (md_beat_i != 1'b0);

  // Both RAMs are read by the pick register's entry when it moves to the offer stage. A
  // picked entry's line is complete, and its words are written again only by the entry's next
  // read (after this one's rd_done): a read and a write never name one address in a cycle.
  reg                   ms_p_valid_q;
  reg  [     TRK_W-1:0] ms_p_trk_q;
  wire                  ms_p_move;
  wire [EHN_BEAT_W-1:0] ms_lo_ram;
  wire [EHN_BEAT_W-1:0] ms_hi_ram;

  ehn_ram_2p #(
    .DEPTH(TRK_DEPTH),
    .WIDTH(EHN_BEAT_W)
  ) u_park_lo (
    .clk      (clk),
    .rd_en_i  (ms_p_move),
    .rd_addr_i(ms_p_trk_q),
    .rd_data_o(ms_lo_ram),
    .wr_en_i  (ms_lo_hs),
    .wr_addr_i(md_trk_i),
    .wr_data_i(md_data_i)
  );

  ehn_ram_2p #(
    .DEPTH(TRK_DEPTH),
    .WIDTH(EHN_BEAT_W)
  ) u_park_hi (
    .clk      (clk),
    .rd_en_i  (ms_p_move),
    .rd_addr_i(ms_p_trk_q),
    .rd_data_o(ms_hi_ram),
    .wr_en_i  (ms_hi_hs),
    .wr_addr_i(md_trk_i),
    .wr_data_i(md_data_i)
  );

  // -------------------------------------------------------------------------
  // Per entry: beat poison (datapath flops) and the line-complete flag (reset)
  // -------------------------------------------------------------------------
  reg     [TRK_DEPTH-1:0] ms_lo_poison_q;
  reg     [TRK_DEPTH-1:0] ms_hi_poison_q;
  reg     [TRK_DEPTH-1:0] ms_full_q;
  reg     [TRK_DEPTH-1:0] ms_full_d;
  reg     [TRK_DEPTH-1:0] ms_o_oh_q;
  reg     [TRK_DEPTH-1:0] ms_p_oh_q;
  wire                    ms_done;
  integer                 ent;

  always @(posedge clk) begin
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin
      if (ms_lo_hs & (md_trk_i == ent[TRK_W-1:0])) begin
        ms_lo_poison_q[ent] <= md_poison_i;
      end
      if (ms_hi_hs & (md_trk_i == ent[TRK_W-1:0])) begin
        ms_hi_poison_q[ent] <= md_poison_i;
      end
    end
  end

  // A line becomes complete with its beat 1 and leaves the set when it is taken or dropped.
  always @* begin
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin
      ms_full_d[ent] = ms_full_q[ent];
      if (ms_hi_hs & (md_trk_i == ent[TRK_W-1:0])) begin
        ms_full_d[ent] = 1'b1;
      end else if (ms_done & ms_o_oh_q[ent]) begin
        ms_full_d[ent] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_full_q <= {TRK_DEPTH{1'b0}};
    end else begin
      ms_full_q <= ms_full_d;
    end
  end

  // -------------------------------------------------------------------------
  // Pick: the line completed by this cycle's beat 1 when it may leave (it goes straight into
  // the pick register), else round robin over the complete lines that may leave, except the
  // ones in the pick register and the offer stage. A beat 1 comes at most every other cycle,
  // so the round robin gets the pick register at least every other cycle.
  // -------------------------------------------------------------------------
  wire [TRK_DEPTH-1:0] ms_cand;
  wire [TRK_DEPTH-1:0] ms_gnt;
  wire [    TRK_W-1:0] ms_gnt_idx;
  wire [TRK_DEPTH-1:0] ms_md_oh;
  wire                 ms_md_ok;
  wire                 ms_p_fast;
  wire                 ms_p_arb;
  wire                 ms_p_load;
  reg                  ms_p_valid_d;

  genvar sel;
  generate
    for (sel = 0; sel < TRK_DEPTH; sel = sel + 1) begin : g_md_oh
      localparam [TRK_W-1:0] SEL_IDX = sel;
      assign ms_md_oh[sel] = (md_trk_i == SEL_IDX);
    end
  endgenerate

  assign ms_md_ok  = |(ms_md_oh & ok_i);
  assign ms_cand   = ms_full_q & ok_i & ~ms_p_oh_q & ~ms_o_oh_q;
  // The offer stage is free in every cycle, so the pick register moves in every cycle.
  assign ms_p_move = ms_p_valid_q;
  assign ms_p_fast = ms_hi_hs & ms_md_ok;
  assign ms_p_arb  = ~ms_p_fast & |ms_cand;
  assign ms_p_load = ms_p_fast | ms_p_arb;

  ehn_rr_arb #(
    .N(TRK_DEPTH)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (ms_cand),
    .take_i   (ms_p_arb),
    .gnt_o    (ms_gnt),
    .gnt_idx_o(ms_gnt_idx)
  );

  always @* begin
    ms_p_valid_d = ms_p_load;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_p_valid_q <= 1'b0;
      ms_p_oh_q    <= {TRK_DEPTH{1'b0}};
    end else begin
      ms_p_valid_q <= ms_p_valid_d;
      ms_p_oh_q    <= ms_p_fast ? ms_md_oh : (ms_gnt & {TRK_DEPTH{ms_p_arb}});
    end
  end

  // The pick's index, registered beside its one-hot (RAM address, entry compares).
  always @(posedge clk) begin
    if (ms_p_load) begin
      ms_p_trk_q <= ms_p_fast ? md_trk_i : ms_gnt_idx;
    end
  end

  // -------------------------------------------------------------------------
  // Decision of the picked entry: record lookup (outside), poison, formatting
  // -------------------------------------------------------------------------
  reg                  ms_p_lo_poison;
  reg                  ms_p_hi_poison;
  wire [    N_DST-1:0] ms_fmt_dest;
  wire [CCP_HID_W-1:0] ms_fmt_hid;
  wire [EHN_BEATS-1:0] ms_fmt_cpar;
  wire                 ms_p_kill;

  always @* begin
    ms_p_lo_poison = |(ms_p_oh_q & ms_lo_poison_q);
    ms_p_hi_poison = |(ms_p_oh_q & ms_hi_poison_q);
  end

  assign lk_oh_o   = ms_p_oh_q;
  // The table shows a timeout from the next cycle: a report in this cycle drops the line here.
  assign ms_p_kill = tmo_valid_i & (tmo_trk_i == ms_p_trk_q);

  ehn_dtx_fmt #(
    .N_CCP    (N_CCP),
    .N_IOP    (N_IOP),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_fmt (
    .trk_i   (ms_p_trk_q),
    .route_i (lk_route_i & ~ms_p_kill),
    .info_i  (lk_info_i),
    .poison_i({ms_p_hi_poison, ms_p_lo_poison}),
    .dest_o  (ms_fmt_dest),
    .hid_o   (ms_fmt_hid),
    .cpar_o  (ms_fmt_cpar)
  );

  // -------------------------------------------------------------------------
  // Offer stage: the line (both beats from the RAMs) with its decision; offered for one
  // cycle, then given back to the park if not taken
  // -------------------------------------------------------------------------
  reg                          ms_o_valid_q;
  reg                          ms_o_valid_d;
  reg                          ms_o_route_q;
  reg  [            N_DST-1:0] ms_o_dest_q;
  reg  [        EHN_BEATS-1:0] ms_o_cpar_q;
  reg  [DTX_INFO_PORT_LSB-1:0] ms_o_info_q;  // txnid, grant, ack_cnt
  reg  [        CCP_HID_W-1:0] ms_o_hid_q;
  reg                          ms_o_lo_poison_q;
  reg                          ms_o_hi_poison_q;
  reg  [            TRK_W-1:0] ms_o_trk_q;
  wire                         ms_o_take;
  wire                         ms_o_drop;

  // A routed line not taken in its cycle of offer goes back to the park: its entry stays
  // complete and is picked again when its destination shows room. No timeout report reaches
  // the offer stage: the entry's memory timer has been stopped since the cycle after beat 1
  // (full_o), which cancels a report from the cycle after that on.
  assign ms_o_take = ms_o_valid_q & ms_o_route_q & take_i;
  assign ms_o_drop = ms_o_valid_q & ~ms_o_route_q;
  assign ms_done   = ms_o_take | ms_o_drop;

  // Every offered line leaves the stage in its cycle (taken, dropped or given back).
  always @* begin
    ms_o_valid_d = ms_p_move;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_o_valid_q <= 1'b0;
      ms_o_oh_q    <= {TRK_DEPTH{1'b0}};
    end else begin
      ms_o_valid_q <= ms_o_valid_d;
      ms_o_oh_q    <= ms_p_oh_q & {TRK_DEPTH{ms_p_move}};
    end
  end

  always @(posedge clk) begin
    if (ms_p_move) begin
      ms_o_trk_q       <= ms_p_trk_q;
      ms_o_route_q     <= lk_route_i & ~ms_p_kill;
      ms_o_dest_q      <= ms_fmt_dest;
      ms_o_cpar_q      <= ms_fmt_cpar;
      ms_o_info_q      <= lk_info_i[DTX_INFO_PORT_LSB-1:0];
      ms_o_hid_q       <= ms_fmt_hid;
      ms_o_lo_poison_q <= ms_p_lo_poison;
      ms_o_hi_poison_q <= ms_p_hi_poison;
    end
  end

  // Data parity at the RAMs' output, in the cycle of offer.
  wire [EHN_DAT_PAR_W-1:0] ms_lo_ram_dpar;
  wire [EHN_DAT_PAR_W-1:0] ms_hi_ram_dpar;

  genvar lane;
  generate
    for (lane = 0; lane < EHN_DAT_PAR_W; lane = lane + 1) begin : g_dpar
      ehn_parity #(
        .WIDTH(EHN_DAT_LANE_W)
      ) u_lo_dpar (
        .data_i(ms_lo_ram[lane*EHN_DAT_LANE_W+:EHN_DAT_LANE_W]),
        .par_o (ms_lo_ram_dpar[lane])
      );
      ehn_parity #(
        .WIDTH(EHN_DAT_LANE_W)
      ) u_hi_dpar (
        .data_i(ms_hi_ram[lane*EHN_DAT_LANE_W+:EHN_DAT_LANE_W]),
        .par_o (ms_hi_ram_dpar[lane])
      );
    end
  endgenerate

  wire [   EHN_BEAT_W-1:0] ms_o_lo_data = ms_lo_ram;
  wire [   EHN_BEAT_W-1:0] ms_o_hi_data = ms_hi_ram;
  wire [EHN_DAT_PAR_W-1:0] ms_o_lo_dpar = ms_lo_ram_dpar;
  wire [EHN_DAT_PAR_W-1:0] ms_o_hi_dpar = ms_hi_ram_dpar;

  // -------------------------------------------------------------------------
  // Offer and the destination word
  // -------------------------------------------------------------------------
  // take_i is a subset of req_o: only a routed line is taken.
  assign req_o = {N_DST{ms_o_valid_q}} & ms_o_dest_q;

  assign word_o[DTX_Q_B0_LSB+:DTX_QB_W] = {
    ms_o_cpar_q[0], ms_o_lo_poison_q, ms_o_lo_dpar, ms_o_lo_data
  };
  assign word_o[DTX_Q_B1_LSB+:DTX_QB_W] = {
    ms_o_cpar_q[1], ms_o_hi_poison_q, ms_o_hi_dpar, ms_o_hi_data
  };
  assign word_o[DTX_Q_ACK_LSB+:CCP_ACK_W] = ms_o_info_q[DTX_INFO_ACK_LSB+:CCP_ACK_W];
  assign word_o[DTX_Q_GRANT_LSB+:CCP_GRANT_W] = ms_o_info_q[DTX_INFO_GRANT_LSB+:CCP_GRANT_W];
  assign word_o[DTX_Q_HID_LSB+:CCP_HID_W] = ms_o_hid_q;
  assign word_o[DTX_Q_TXN_LSB+:CCP_TXN_W] = ms_o_info_q[DTX_INFO_TXN_LSB+:CCP_TXN_W];

  assign done_valid_o = ms_done;
  assign done_trk_o = ms_o_trk_q;
  assign ofr_oh_o = ms_o_oh_q;
  assign cmt_valid_o = ms_o_take;
  assign full_o = ms_full_q;

endmodule
