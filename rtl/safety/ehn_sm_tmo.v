// ehn_sm_tmo: per-entry request, snoop and memory timeouts of the safety manager.
// Each kind has one time base that ticks every P = ceil(HN_TMO / 8) cycles (none when the
// timeout is 0; restarted when HN_TMO changes) and four age bits per tracker entry: a start
// event arms the timer, each tick advances it, nine ticks make it due (HN_TMO + 2 to
// HN_TMO + P + 8 cycles after the start), a pick marks it fired, a stop event clears it; a
// snoop restart (tmo_snp_rearm_i, a line committed) re-arms a running one. A memory timer is
// also held stopped while its entry's read has arrived (tmo_mem_arrived_i, a level).
// A snoop timer whose entry waits for an isolated port (tmo_snp_now_i) is due at once.
// Stage s1: each kind picks one due timer per cycle (ehn_first_one) into a one-hot register
// and its encoded index.
// Stage s2: one kind per cycle is taken, the one whose pick register was loaded first (ties:
// SNP, MEM, REQ); the entry's record is selected by AND-OR with the one-hot pick and registered
// as the report (rpt_*). A start, stop or restart of the picked entry cancels the report.
// Latency: timer due in cycle t, report in t+2 when no other timer waits. Handshakes: none;
// the report is a one-cycle pulse.

module ehn_sm_tmo (
  clk,
  rst_n,
  cfg_tmo_req_i,
  cfg_tmo_snp_i,
  cfg_tmo_mem_i,
  tmo_req_start_i,
  tmo_req_stop_i,
  tmo_snp_start_i,
  tmo_snp_stop_i,
  tmo_mem_start_i,
  tmo_mem_stop_i,
  tmo_snp_now_i,
  tmo_snp_rearm_i,
  tmo_mem_arrived_i,
  ent_src_i,
  ent_line_i,
  ent_snp_port_i,
  inj_tmo_i,
  inj_tmo_ent_i,
  inj_tmo_done_o,
  rpt_valid_o,
  rpt_kind_o,
  rpt_trk_o,
  rpt_port_o,
  rpt_line_o
);

  parameter TRK_DEPTH = 128;  // tracker entries
  parameter PA_W = 40;  // physical address width

  // The shared includes declare every project constant; a module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "ehn_defs.vh"
  `include "ehn_regmap.vh"
  `include "ehn_sm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam STEP_W = REG_DATA_W - TMO_STEP_SH + 1;  // ceil((2^32 - 1) / 8) = 2^29: 30 bits

  // Clock and reset
  input wire clk;
  input wire rst_n;
  // Timeout values in cycles (HN_TMO_REQ, HN_TMO_SNP, HN_TMO_MEM); 0 disables the kind
  input wire [REG_DATA_W-1:0] cfg_tmo_req_i;
  input wire [REG_DATA_W-1:0] cfg_tmo_snp_i;
  input wire [REG_DATA_W-1:0] cfg_tmo_mem_i;
  // Start and stop events per tracker entry
  input wire [TRK_DEPTH-1:0] tmo_req_start_i;  // entry allocated
  input wire [TRK_DEPTH-1:0] tmo_req_stop_i;  // entry freed
  input wire [TRK_DEPTH-1:0] tmo_snp_start_i;  // the entry's snoops issued
  input wire [TRK_DEPTH-1:0] tmo_snp_stop_i;  // the entry's last snoop answer counted
  input wire [TRK_DEPTH-1:0] tmo_mem_start_i;  // the entry's AR or AW issued
  input wire [TRK_DEPTH-1:0] tmo_mem_stop_i;  // the entry's write done (the tracker)
  input wire [TRK_DEPTH-1:0] tmo_snp_now_i;  // level: an armed snoop timer is due at once
  input wire [TRK_DEPTH-1:0] tmo_snp_rearm_i;  // a running snoop timer restarts (line committed)
  input wire [TRK_DEPTH-1:0] tmo_mem_arrived_i;  // level: the entry's read line is complete
  // Per-entry records for the report
  input wire [TRK_DEPTH*SRC_W-1:0] ent_src_i;  // requester
  input wire [TRK_DEPTH*LINE_W-1:0] ent_line_i;  // line address
  input wire [TRK_DEPTH*SRC_W-1:0] ent_snp_port_i;  // lowest port still to answer a snoop
  // Forced timeout (HN_ERRINJ.SEL = TMO): per kind, an armed entry of inj_tmo_ent_i is taken
  // by that kind's next pick as if it were due
  input wire [TMO_KINDS-1:0] inj_tmo_i;
  input wire [TRK_DEPTH-1:0] inj_tmo_ent_i;
  output wire inj_tmo_done_o;  // a pick took an injected entry while its kind's inj_tmo_i
  // Timeout report (one-cycle pulse)
  output wire rpt_valid_o;
  output wire [TMO_KIND_W-1:0] rpt_kind_o;
  output wire [TRK_W-1:0] rpt_trk_o;
  output wire [SRC_W-1:0] rpt_port_o;  // requester, or the silent target for TMO_SNP
  output wire [LINE_W-1:0] rpt_line_o;

  // Per-kind vectors, kind k at [k*TRK_DEPTH +: TRK_DEPTH] (TMO_REQ, TMO_SNP, TMO_MEM)
  wire [ TMO_KINDS*TRK_DEPTH-1:0] to_start;
  wire [ TMO_KINDS*TRK_DEPTH-1:0] to_stop;
  wire [ TMO_KINDS*TRK_DEPTH-1:0] to_now;  // due at once (an isolated snoop target)
  wire [ TMO_KINDS*TRK_DEPTH-1:0] to_rearm;  // a running timer restarts
  wire [TMO_KINDS*REG_DATA_W-1:0] to_cfg;
  wire [ TMO_KINDS*TRK_DEPTH-1:0] to_pick_q;  // s1 one-hot picks
  wire [     TMO_KINDS*TRK_W-1:0] to_pick_idx_q;  // s1 picks as entry indices
  wire [           TMO_KINDS-1:0] to_pick_vld_q;  // s1 pick registers hold a pick
  wire [           TMO_KINDS-1:0] to_take;  // s2 takes this kind's pick, one-hot
  wire [           TMO_KINDS-1:0] to_load;  // s1 of this kind loads a new pick
  wire [           TMO_KINDS-1:0] to_inj;  // forced timeout of this kind
  wire [           TMO_KINDS-1:0] to_inj_done;  // ... taken by this kind's pick
  wire [           TMO_KINDS-1:0] to_new;  // this kind's pick register takes a new pick

  assign to_start       = {tmo_mem_start_i, tmo_snp_start_i, tmo_req_start_i};
  assign to_stop        = {tmo_mem_stop_i | tmo_mem_arrived_i, tmo_snp_stop_i, tmo_req_stop_i};
  assign to_now         = {{TRK_DEPTH{1'b0}}, tmo_snp_now_i, {TRK_DEPTH{1'b0}}};
  assign to_rearm       = {{TRK_DEPTH{1'b0}}, tmo_snp_rearm_i, {TRK_DEPTH{1'b0}}};
  assign to_cfg         = {cfg_tmo_mem_i, cfg_tmo_snp_i, cfg_tmo_req_i};
  assign to_inj         = inj_tmo_i;
  assign inj_tmo_done_o = |to_inj_done;

  genvar kind;
  genvar ent;
  generate
    for (kind = 0; kind < TMO_KINDS; kind = kind + 1) begin : g_kind
      // ---------------------------------------------------------------------
      // Time base: a tick every P = ceil(HN_TMO / 8) cycles
      // ---------------------------------------------------------------------
      wire [REG_DATA_W-1:0] cfg;
      wire [    STEP_W-1:0] step_d;  // ceil(HN_TMO / 8)
      reg  [    STEP_W-1:0] step_q;  // P, registered from the configuration
      reg  [    STEP_W-1:0] cnt_q;  // cycles to the next tick
      reg  [    STEP_W-1:0] cnt_d;
      reg  [REG_DATA_W-1:0] cfg_q;  // the value the step was last taken from
      reg                   reload_q;  // the value changed: restart the count from the new step
      wire                  base_on;
      wire                  tick;

      assign cfg = to_cfg[kind*REG_DATA_W+:REG_DATA_W];
      assign step_d  = {1'b0, cfg[REG_DATA_W-1:TMO_STEP_SH]} +
                       {{(STEP_W - 1) {1'b0}}, |cfg[TMO_STEP_SH-1:0]};
      assign base_on = (step_q != {STEP_W{1'b0}});
      assign tick = base_on && (cnt_q == {STEP_W{1'b0}});

      // A new value restarts the count in the cycle after the step register takes it, so a
      // timer started after the write sees the new step from its start.
      always @* begin
        cnt_d = cnt_q;
        if (!base_on) begin
          cnt_d = {STEP_W{1'b0}};
        end else if (tick || reload_q) begin
          cnt_d = step_q - {{(STEP_W - 1) {1'b0}}, 1'b1};
        end else begin
          cnt_d = cnt_q - {{(STEP_W - 1) {1'b0}}, 1'b1};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          step_q   <= {STEP_W{1'b0}};
          cnt_q    <= {STEP_W{1'b0}};
          cfg_q    <= {REG_DATA_W{1'b0}};
          reload_q <= 1'b0;
        end else begin
          step_q   <= step_d;
          cnt_q    <= cnt_d;
          cfg_q    <= cfg;
          reload_q <= (cfg != cfg_q);
        end
      end

      // ---------------------------------------------------------------------
      // Per-entry ages
      // ---------------------------------------------------------------------
      wire [TRK_DEPTH-1:0] start;
      wire [TRK_DEPTH-1:0] stop;
      wire [TRK_DEPTH-1:0] now;
      wire [TRK_DEPTH-1:0] rearm;
      wire [TRK_DEPTH-1:0] clear;  // start, stop or restart: any pick of the entry is void
      wire [TRK_DEPTH-1:0] due;
      wire [TRK_DEPTH-1:0] armed;  // age 1 to 6
      wire [TRK_DEPTH-1:0] cand;
      wire [TRK_DEPTH-1:0] first;
      wire [TRK_DEPTH-1:0] set_fired;  // picked in this cycle
      reg  [TRK_DEPTH-1:0] pick_q;
      wire [TRK_DEPTH-1:0] pick_d;
      reg                  pick_vld_q;
      wire [    TRK_W-1:0] first_idx;
      reg  [    TRK_W-1:0] pick_idx_q;

      assign start = to_start[kind*TRK_DEPTH+:TRK_DEPTH];
      assign stop  = to_stop[kind*TRK_DEPTH+:TRK_DEPTH];
      assign now   = to_now[kind*TRK_DEPTH+:TRK_DEPTH];
      assign rearm = to_rearm[kind*TRK_DEPTH+:TRK_DEPTH];
      assign clear = start | stop | rearm;

      for (ent = 0; ent < TRK_DEPTH; ent = ent + 1) begin : g_ent
        reg [TMO_AGE_W-1:0] age_q;
        reg [TMO_AGE_W-1:0] age_d;

        assign due[ent]   = (age_q == TMO_AGE_DUE);
        assign armed[ent] = (age_q != TMO_AGE_IDLE) && (age_q != TMO_AGE_FIRED);

        // Start wins over stop; both win over a pick and a tick.
        always @* begin
          age_d = age_q;
          if (start[ent]) begin
            age_d = TMO_AGE_START;
          end else if (stop[ent]) begin
            age_d = TMO_AGE_IDLE;
          end else if (rearm[ent] && (age_q != TMO_AGE_IDLE)) begin
            // A restart of a running timer (armed, due, or picked and now cancelled).
            age_d = TMO_AGE_START;
          end else if (set_fired[ent]) begin
            age_d = TMO_AGE_FIRED;
          end else if (now[ent] && armed[ent]) begin
            age_d = TMO_AGE_DUE;
          end else if (tick && armed[ent] && !due[ent]) begin
            age_d = age_q + {{(TMO_AGE_W - 1) {1'b0}}, 1'b1};
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            age_q <= TMO_AGE_IDLE;
          end else begin
            age_q <= age_d;
          end
        end
      end

      // ---------------------------------------------------------------------
      // s1: one-hot pick of the lowest due timer, registered
      // ---------------------------------------------------------------------
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TRK_DEPTH-1:0] first_above;  // not needed here
      /* verilator lint_on UNUSEDSIGNAL */

      assign cand              = due | ({TRK_DEPTH{to_inj[kind]}} & inj_tmo_ent_i & armed);
      assign to_inj_done[kind] = to_inj[kind] && to_load[kind] && |(first & inj_tmo_ent_i);
      assign to_load[kind]     = !pick_vld_q || to_take[kind];
      assign set_fired         = to_load[kind] ? first : {TRK_DEPTH{1'b0}};
      // A start or stop of the picked entry voids the pick.
      assign pick_d            = (to_load[kind] ? first : pick_q) & ~clear;

      ehn_first_one #(
        .N(TRK_DEPTH)
      ) u_pick (
        .vec_i  (cand),
        .first_o(first),
        .above_o(first_above)
      );

      // The index is encoded here from the first-one output, which is one-hot or zero by
      // construction, so that s2 only selects among three registered indices.
      ehn_onehot_enc #(
        .N(TRK_DEPTH)
      ) u_pick_enc (
        .onehot_i(first),
        .idx_o   (first_idx)
      );

      always @(posedge clk) begin
        if (to_load[kind]) begin
          pick_idx_q <= first_idx;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_q     <= {TRK_DEPTH{1'b0}};
          pick_vld_q <= 1'b0;
        end else begin
          pick_q     <= pick_d;
          pick_vld_q <= |pick_d;
        end
      end

      assign to_new[kind]                         = to_load[kind] && |(first & ~clear);
      assign to_pick_q[kind*TRK_DEPTH+:TRK_DEPTH] = pick_q;
      assign to_pick_vld_q[kind]                  = pick_vld_q;
      assign to_pick_idx_q[kind*TRK_W+:TRK_W]     = pick_idx_q;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // s2: take one kind (SNP, MEM, REQ), select the entry's record, register the report
  // -------------------------------------------------------------------------
  wire    [ TRK_DEPTH-1:0] s2_pick;  // taken kind's pick, minus a stop or start in this cycle
  wire    [     TRK_W-1:0] s2_trk;
  wire                     s2_valid;
  wire    [TMO_KIND_W-1:0] s2_kind;
  reg     [     SRC_W-1:0] s2_port;
  reg     [    LINE_W-1:0] s2_line;
  integer                  ent_m;

  // Age order of the three pick registers: to_older_q bit SM = the SNP pick was loaded before
  // the MEM pick, SR = SNP before REQ, MR = MEM before REQ. A register that takes a new pick
  // becomes younger than the others; two loaded in one cycle keep the order SNP, MEM, REQ.
  localparam OLD_SM = 0;
  localparam OLD_SR = 1;
  localparam OLD_MR = 2;
  reg  [2:0] to_older_q;
  reg  [2:0] to_older_d;
  wire       to_vld_snp;
  wire       to_vld_mem;
  wire       to_vld_req;

  assign to_vld_snp = to_pick_vld_q[TMO_SNP];
  assign to_vld_mem = to_pick_vld_q[TMO_MEM];
  assign to_vld_req = to_pick_vld_q[TMO_REQ];

  always @* begin
    to_older_d = to_older_q;
    // For a pair (a, b), a before b in the tie order: a alone new makes a the younger, b new
    // (alone or with a) makes a the older.
    if (to_new[TMO_SNP] || to_new[TMO_MEM]) begin
      to_older_d[OLD_SM] = to_new[TMO_MEM];
    end
    if (to_new[TMO_SNP] || to_new[TMO_REQ]) begin
      to_older_d[OLD_SR] = to_new[TMO_REQ];
    end
    if (to_new[TMO_MEM] || to_new[TMO_REQ]) begin
      to_older_d[OLD_MR] = to_new[TMO_REQ];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_older_q <= 3'b111;
    end else begin
      to_older_q <= to_older_d;
    end
  end

  // A kind is taken when its pick is older than every other valid pick.
  assign to_take[TMO_SNP] = to_vld_snp && (!to_vld_mem || to_older_q[OLD_SM]) &&
                            (!to_vld_req || to_older_q[OLD_SR]);
  assign to_take[TMO_MEM] = to_vld_mem && (!to_vld_snp || !to_older_q[OLD_SM]) &&
                            (!to_vld_req || to_older_q[OLD_MR]);
  assign to_take[TMO_REQ] = to_vld_req && (!to_vld_snp || !to_older_q[OLD_SR]) &&
                            (!to_vld_mem || !to_older_q[OLD_MR]);

  assign s2_pick = (({TRK_DEPTH{to_take[TMO_REQ]}} & to_pick_q[TMO_REQ*TRK_DEPTH+:TRK_DEPTH]) |
                    ({TRK_DEPTH{to_take[TMO_SNP]}} & to_pick_q[TMO_SNP*TRK_DEPTH+:TRK_DEPTH]) |
                    ({TRK_DEPTH{to_take[TMO_MEM]}} & to_pick_q[TMO_MEM*TRK_DEPTH+:TRK_DEPTH])) &
                   ~(({TRK_DEPTH{to_take[TMO_REQ]}} & (tmo_req_start_i | tmo_req_stop_i)) |
                     ({TRK_DEPTH{to_take[TMO_SNP]}} & (tmo_snp_start_i | tmo_snp_stop_i |
                                                       tmo_snp_rearm_i)) |
                     ({TRK_DEPTH{to_take[TMO_MEM]}} & (tmo_mem_start_i | tmo_mem_stop_i |
                                                       tmo_mem_arrived_i)));
  assign s2_valid = |s2_pick;
  assign s2_kind = to_take[TMO_SNP] ? TMO_SNP : to_take[TMO_MEM] ? TMO_MEM : TMO_REQ;

  assign s2_trk = ({TRK_W{to_take[TMO_REQ]}} & to_pick_idx_q[TMO_REQ*TRK_W+:TRK_W]) |
                  ({TRK_W{to_take[TMO_SNP]}} & to_pick_idx_q[TMO_SNP*TRK_W+:TRK_W]) |
                  ({TRK_W{to_take[TMO_MEM]}} & to_pick_idx_q[TMO_MEM*TRK_W+:TRK_W]);

  // The snoop timeout names the silent target, the others the requester.
  always @* begin
    s2_port = {SRC_W{1'b0}};
    s2_line = {LINE_W{1'b0}};
    for (ent_m = 0; ent_m < TRK_DEPTH; ent_m = ent_m + 1) begin
      s2_port = s2_port | ({SRC_W{s2_pick[ent_m] && to_take[TMO_SNP]}} &
                           ent_snp_port_i[ent_m*SRC_W+:SRC_W]) |
                          ({SRC_W{s2_pick[ent_m] && !to_take[TMO_SNP]}} &
                           ent_src_i[ent_m*SRC_W+:SRC_W]);
      s2_line = s2_line | ({LINE_W{s2_pick[ent_m]}} & ent_line_i[ent_m*LINE_W+:LINE_W]);
    end
  end

  reg                  rpt_valid_q;
  reg [TMO_KIND_W-1:0] rpt_kind_q;
  reg [     TRK_W-1:0] rpt_trk_q;
  reg [     SRC_W-1:0] rpt_port_q;
  reg [    LINE_W-1:0] rpt_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_valid_q <= 1'b0;
    end else begin
      rpt_valid_q <= s2_valid;
    end
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      rpt_kind_q <= s2_kind;
      rpt_trk_q  <= s2_trk;
      rpt_port_q <= s2_port;
      rpt_line_q <= s2_line;
    end
  end

  assign rpt_valid_o = rpt_valid_q;
  assign rpt_kind_o  = rpt_kind_q;
  assign rpt_trk_o   = rpt_trk_q;
  assign rpt_port_o  = rpt_port_q;
  assign rpt_line_o  = rpt_line_q;

endmodule
