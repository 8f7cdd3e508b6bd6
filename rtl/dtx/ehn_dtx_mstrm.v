// ehn_dtx_mstrm: one memory read-data stream of direct transfer. Beats are routed by their
// entry (md_trk, from RID) and their beat index only, so beats of different entries may
// interleave. Beat 0 is parked in a one-port RAM at its entry's address (its poison in a flop
// per entry); at beat 1 both are read and, one cycle later, the line enters a two-line queue. The queue head looks its
// entry's memory record up in the routing table (outside) and, once decided, moves into the
// decided-line register (ehn_dtx_dec), which offers a ROUTE line to its destination queue and
// lets a DROP line go in the next cycle.
// Latency: beat 1 taken in cycle c: line in the queue in c+1, at its head in c+2, in the
// decided-line register in c+3 (with a decided record), offered in c+3.
// Handshakes: md valid/ready; md_ready_o is 1 for beat 0 and, for beat 1, "the queue has room
// for this line and the one in the beat-1 register" (registered state only). req_o/take_i as
// in ehn_dtx_dq; done_valid_o (combinational) when a line leaves the decided-line register.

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
  localparam PARK_W = EHN_BEAT_W + 1;  // beat 0 data and poison
  localparam LQ_W = TRK_W + DTX_RL_W;  // stream queue word: {entry, line}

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
  // Memory-record lookup of the queue head's entry (combinational, outside)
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
  // Input: beat 0 parked by entry, beat 1 registered while its beat 0 is read
  // -------------------------------------------------------------------------
  wire                  ms_hs;
  wire                  ms_room;
  wire [    PARK_W-1:0] ms_park_rd;
  wire [EHN_BEAT_W-1:0] ms_park_data;
  reg                   ms_hi_valid_q;
  reg                   ms_hi_valid_d;
  reg  [     TRK_W-1:0] ms_hi_trk_q;
  reg  [EHN_BEAT_W-1:0] ms_hi_data_q;
  reg                   ms_hi_poison_q;
  wire                  ms_lq_room;
  wire [           1:0] ms_lq_count;

  // The stream queue takes the beat-1 register's line in the cycle after it is loaded; a
  // beat 1 is taken only when the queue will have room for it then.
  assign ms_room    = (ms_lq_count == 2'd0) | ((ms_lq_count == 2'd1) & ~ms_hi_valid_q);
  assign md_ready_o = (md_beat_i == 1'b0) | ms_room;
  assign ms_hs      = md_valid_i & md_ready_o;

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

  // Beat 0's poison per entry in flops (the RAM word is exactly one beat); read with the
  // RAM word, in the cycle after beat 1's handshake.
  reg     [TRK_DEPTH-1:0] ms_park_poison_q;
  reg                     ms_park_poison_rd_q;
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

  always @(posedge clk) begin
    if (ms_hi_valid_d) begin
      ms_park_poison_rd_q <= ms_park_poison_sel;
    end
  end

  assign ms_park_rd = {ms_park_poison_rd_q, ms_park_data};

  always @* begin
    ms_hi_valid_d = ms_hs & (md_beat_i != 1'b0);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_hi_valid_q <= 1'b0;
    end else begin
      ms_hi_valid_q <= ms_hi_valid_d;
    end
  end

  always @(posedge clk) begin
    if (ms_hi_valid_d) begin
      ms_hi_trk_q    <= md_trk_i;
      ms_hi_data_q   <= md_data_i;
      ms_hi_poison_q <= md_poison_i;
    end
  end

  // -------------------------------------------------------------------------
  // Stream queue of assembled lines
  // -------------------------------------------------------------------------
  wire            ms_hd_valid;
  wire            ms_hd_pop;
  wire [LQ_W-1:0] ms_hd;
  wire            ms_dc_ready;

  ehn_fifo #(
    .WIDTH(LQ_W),
    .DEPTH(2)
  ) u_lq (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (ms_hi_valid_q),
    .in_ready_o (ms_lq_room),
    .in_data_i  ({ms_hi_trk_q, ms_hi_poison_q, ms_hi_data_q, ms_park_rd}),
    .out_valid_o(ms_hd_valid),
    .out_ready_i(ms_hd_pop),
    .out_data_o (ms_hd),
    .count_o    (ms_lq_count)
  );

  // ms_lq_room is high whenever the beat-1 register holds a line (see ms_room); a bound
  // checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire ms_unused_room = ms_lq_room;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lk_trk_o  = ms_hd[DTX_RL_W+:TRK_W];
  assign ms_hd_pop = ms_hd_valid & lk_decided_i & ms_dc_ready;

  // -------------------------------------------------------------------------
  // Decided-line register
  // -------------------------------------------------------------------------
  wire             ms_dc_valid;
  wire             ms_dc_route;
  wire [N_CCP-1:0] ms_dc_dest;
  wire [TRK_W-1:0] ms_dc_trk;
  wire             ms_dc_leave;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             ms_dc_side;  // a memory line carries no side field
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_dtx_dec #(
    .N_CCP    (N_CCP),
    .TRK_DEPTH(TRK_DEPTH),
    .SIDE_W   (1)
  ) u_dec (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (ms_hd_valid & lk_decided_i),
    .in_ready_o (ms_dc_ready),
    .in_trk_i   (lk_trk_o),
    .in_line_i  (ms_hd[DTX_RL_W-1:0]),
    .in_route_i (lk_route_i),
    .in_info_i  (lk_info_i),
    .in_side_i  (1'b0),
    .out_valid_o(ms_dc_valid),
    .out_route_o(ms_dc_route),
    .out_dest_o (ms_dc_dest),
    .out_trk_o  (ms_dc_trk),
    .out_word_o (word_o),
    .out_side_o (ms_dc_side),
    .leave_i    (ms_dc_leave)
  );

  // take_i is a subset of req_o: only a routed line is taken.
  assign req_o        = {N_CCP{ms_dc_valid}} & ms_dc_dest;
  assign ms_dc_leave  = ms_dc_valid & (~ms_dc_route | take_i);
  assign done_valid_o = ms_dc_leave;
  assign done_trk_o   = ms_dc_trk;

endmodule
