// ehn_dtx_mstrm: one memory read-data stream of direct transfer. Beats are routed by their
// entry (md_trk, from RID) and their beat index only, so beats of different entries may
// interleave. Beat 0 is parked in a one-port RAM at its entry's address (its poison in a flop
// per entry). Beat 1 is taken into the line register while the RAM reads its beat 0, and the
// entry's memory record is looked up (outside) by md_trk in the same cycle; a decided record
// is registered with the line (decision register), an undecided one is looked up again by the
// line register's entry every cycle until the action has written it. A ROUTE line is offered
// to its destination queue; a DROP line leaves at once.
// Latency: beat 1 taken in cycle c with a decided record: offered in c+1 (beat 0 straight from
// the RAM's output), so a destination queue with room takes the line in c+1.
// Handshakes: md valid/ready; md_ready_o is 1 for beat 0 and, for beat 1, the registered "line
// register empty". req_o/take_i as in ehn_dtx_dq; done_valid_o (combinational) when the line
// leaves (taken or dropped).

module ehn_dtx_mstrm (
  clk,
  rst_n,
  md_valid_i,
  md_ready_o,
  md_trk_i,
  md_beat_i,
  md_data_i,
  md_poison_i,
  lk_trk_o,
  lk_decided_i,
  lk_route_i,
  lk_info_i,
  req_o,
  word_o,
  take_i,
  done_valid_o,
  done_trk_o
);

  parameter N_CCP = 8;  // coherent ports (destination queues), 1 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128

  `include "ehn_defs.vh"
  `include "ehn_dtx_fields.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);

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
  // Memory-record lookup (combinational, outside)
  output wire [TRK_W-1:0] lk_trk_o;
  input wire lk_decided_i;
  input wire lk_route_i;
  input wire [DTX_INFO_W-1:0] lk_info_i;
  // Offer to the destination queues
  output wire [N_CCP-1:0] req_o;
  output wire [DTX_Q_W-1:0] word_o;
  input wire take_i;
  // A read's line left (routed into its queue, or dropped)
  output wire done_valid_o;
  output wire [TRK_W-1:0] done_trk_o;

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_dtx_mstrm: N_CCP must be 1 to 16");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_dtx_mstrm: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Input: beat 0 parked by entry; beat 1 into the line register
  // -------------------------------------------------------------------------
  reg                   ms_ln_valid_q;
  reg                   ms_ln_valid_d;
  wire                  ms_hs;
  wire                  ms_hi_hs;
  wire                  ms_leave;
  wire [EHN_BEAT_W-1:0] ms_park_data;

  // A beat 1 is taken only into an empty line register (registered state only).
  assign md_ready_o = (md_beat_i == 1'b0) | ~ms_ln_valid_q;
  assign ms_hs      = md_valid_i & md_ready_o;
  assign ms_hi_hs   = ms_hs & (md_beat_i != 1'b0);

  // Beat 0 writes its entry's word; beat 1 reads it. One beat per cycle: never both.
  ehn_ram_1p #(
    .DEPTH(TRK_DEPTH),
    .WIDTH(EHN_BEAT_W)
  ) u_park (
    .clk    (clk),
    .en_i   (ms_hs),
    .we_i   (md_beat_i == 1'b0),
    .addr_i (md_trk_i),
    .wdata_i(md_data_i),
    .rdata_o(ms_park_data)
  );

  // Beat 0's poison per entry in flops (the RAM word is exactly one beat).
  reg     [TRK_DEPTH-1:0] ms_park_poison_q;
  reg                     ms_park_poison_sel;
  integer                 ent;

  always @(posedge clk) begin
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin
      if (ms_hs & (md_beat_i == 1'b0) & (md_trk_i == ent[TRK_W-1:0])) begin
        ms_park_poison_q[ent] <= md_poison_i;
      end
    end
  end

  always @* begin
    ms_park_poison_sel = 1'b0;
    for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin
      ms_park_poison_sel = ms_park_poison_sel |
                           ((md_trk_i == ent[TRK_W-1:0]) & ms_park_poison_q[ent]);
    end
  end

  // Data parity of beat 1 on the way in, of beat 0 at the RAM's output.
  wire [EHN_DAT_PAR_W-1:0] ms_in_dpar;
  wire [EHN_DAT_PAR_W-1:0] ms_park_dpar;

  genvar lane;
  generate
    for (lane = 0; lane < EHN_DAT_PAR_W; lane = lane + 1) begin : g_dpar
      ehn_parity #(
        .WIDTH(EHN_DAT_LANE_W)
      ) u_in_dpar (
        .data_i(md_data_i[lane*EHN_DAT_LANE_W+:EHN_DAT_LANE_W]),
        .par_o (ms_in_dpar[lane])
      );
      ehn_parity #(
        .WIDTH(EHN_DAT_LANE_W)
      ) u_park_dpar (
        .data_i(ms_park_data[lane*EHN_DAT_LANE_W+:EHN_DAT_LANE_W]),
        .par_o (ms_park_dpar[lane])
      );
    end
  endgenerate

  // Line register: beat 1 from the input; beat 0 is the RAM's output in the register's first
  // cycle and is kept from then on.
  reg  [        TRK_W-1:0] ms_ln_trk_q;
  reg  [   EHN_BEAT_W-1:0] ms_ln_hi_data_q;
  reg  [EHN_DAT_PAR_W-1:0] ms_ln_hi_dpar_q;
  reg                      ms_ln_hi_poison_q;
  reg                      ms_ln_lo_poison_q;
  reg                      ms_ln_first_q;
  reg  [   EHN_BEAT_W-1:0] ms_ln_lo_data_q;
  reg  [EHN_DAT_PAR_W-1:0] ms_ln_lo_dpar_q;
  wire [   EHN_BEAT_W-1:0] ms_ln_lo_data;
  wire [EHN_DAT_PAR_W-1:0] ms_ln_lo_dpar;

  always @* begin
    ms_ln_valid_d = ms_ln_valid_q;
    if (ms_hi_hs) begin
      ms_ln_valid_d = 1'b1;
    end else if (ms_leave) begin
      ms_ln_valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_ln_valid_q <= 1'b0;
      ms_ln_first_q <= 1'b0;
    end else begin
      ms_ln_valid_q <= ms_ln_valid_d;
      ms_ln_first_q <= ms_hi_hs;
    end
  end

  always @(posedge clk) begin
    if (ms_hi_hs) begin
      ms_ln_trk_q       <= md_trk_i;
      ms_ln_hi_data_q   <= md_data_i;
      ms_ln_hi_dpar_q   <= ms_in_dpar;
      ms_ln_hi_poison_q <= md_poison_i;
      ms_ln_lo_poison_q <= ms_park_poison_sel;
    end
  end

  always @(posedge clk) begin
    if (ms_ln_first_q) begin
      ms_ln_lo_data_q <= ms_park_data;
      ms_ln_lo_dpar_q <= ms_park_dpar;
    end
  end

  assign ms_ln_lo_data = ms_ln_first_q ? ms_park_data : ms_ln_lo_data_q;
  assign ms_ln_lo_dpar = ms_ln_first_q ? ms_park_dpar : ms_ln_lo_dpar_q;

  // -------------------------------------------------------------------------
  // Decision register: looked up with the beat-1 handshake (md_trk) or, while the record is
  // undecided, by the line register's entry
  // -------------------------------------------------------------------------
  reg                          ms_dc_valid_q;
  reg                          ms_dc_valid_d;
  reg                          ms_dc_route_q;
  reg  [            N_CCP-1:0] ms_dc_dest_q;
  reg  [        EHN_BEATS-1:0] ms_dc_cpar_q;
  reg  [DTX_INFO_PORT_LSB-1:0] ms_dc_info_q;  // txnid, grant, ack_cnt
  wire                         ms_dc_load;
  wire [            N_CCP-1:0] ms_fmt_dest;
  wire [        CCP_HID_W-1:0] ms_fmt_hid;
  wire [        EHN_BEATS-1:0] ms_fmt_cpar;
  wire [        CCP_HID_W-1:0] ms_ln_hid;
  wire [            TRK_W-1:0] ms_lk_trk;
  wire [        EHN_BEATS-1:0] ms_lk_poison;

  assign ms_lk_trk = ms_ln_valid_q ? ms_ln_trk_q : md_trk_i;
  assign ms_lk_poison = ms_ln_valid_q ? {ms_ln_hi_poison_q, ms_ln_lo_poison_q} :
                                        {md_poison_i, ms_park_poison_sel};
  assign lk_trk_o = ms_lk_trk;
  assign ms_dc_load = lk_decided_i & (ms_ln_valid_q ? ~ms_dc_valid_q : ms_hi_hs);

  ehn_dtx_fmt #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH)
  ) u_fmt (
    .trk_i   (ms_lk_trk),
    .route_i (lk_route_i),
    .info_i  (lk_info_i),
    .poison_i(ms_lk_poison),
    .dest_o  (ms_fmt_dest),
    .hid_o   (ms_fmt_hid),
    .cpar_o  (ms_fmt_cpar)
  );

  // The hid is rebuilt from the line register's entry.
  /* verilator lint_off UNUSEDSIGNAL */
  wire ms_unused_hid = ^ms_fmt_hid;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    ms_dc_valid_d = ms_dc_valid_q;
    if (ms_dc_load) begin
      ms_dc_valid_d = 1'b1;
    end else if (ms_leave) begin
      ms_dc_valid_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_dc_valid_q <= 1'b0;
    end else begin
      ms_dc_valid_q <= ms_dc_valid_d;
    end
  end

  always @(posedge clk) begin
    if (ms_dc_load) begin
      ms_dc_route_q <= lk_route_i;
      ms_dc_dest_q  <= ms_fmt_dest;
      ms_dc_cpar_q  <= ms_fmt_cpar;
      ms_dc_info_q  <= lk_info_i[DTX_INFO_PORT_LSB-1:0];
    end
  end

  // -------------------------------------------------------------------------
  // Offer, leave and the queue word
  // -------------------------------------------------------------------------
  wire ms_ready = ms_ln_valid_q & ms_dc_valid_q;

  // take_i is a subset of req_o: only a routed line is taken.
  assign req_o    = {N_CCP{ms_ready}} & ms_dc_dest_q;
  assign ms_leave = ms_ready & (~ms_dc_route_q | take_i);

  generate
    if (CCP_HID_W > TRK_W) begin : g_hid_pad
      assign ms_ln_hid = {{(CCP_HID_W - TRK_W) {1'b0}}, ms_ln_trk_q};
    end else begin : g_hid
      assign ms_ln_hid = ms_ln_trk_q;
    end
  endgenerate

  assign word_o[DTX_Q_B0_LSB+:DTX_QB_W] = {
    ms_dc_cpar_q[0], ms_ln_lo_poison_q, ms_ln_lo_dpar, ms_ln_lo_data
  };
  assign word_o[DTX_Q_B1_LSB+:DTX_QB_W] = {
    ms_dc_cpar_q[1], ms_ln_hi_poison_q, ms_ln_hi_dpar_q, ms_ln_hi_data_q
  };
  assign word_o[DTX_Q_ACK_LSB+:CCP_ACK_W] = ms_dc_info_q[DTX_INFO_ACK_LSB+:CCP_ACK_W];
  assign word_o[DTX_Q_GRANT_LSB+:CCP_GRANT_W] = ms_dc_info_q[DTX_INFO_GRANT_LSB+:CCP_GRANT_W];
  assign word_o[DTX_Q_HID_LSB+:CCP_HID_W] = ms_ln_hid;
  assign word_o[DTX_Q_TXN_LSB+:CCP_TXN_W] = ms_dc_info_q[DTX_INFO_TXN_LSB+:CCP_TXN_W];

  assign done_valid_o = ms_leave;
  assign done_trk_o = ms_ln_trk_q;

endmodule
