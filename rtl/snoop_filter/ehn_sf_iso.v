// ehn_sf_iso: the snoop filter's own reads (doc/units/snoop_filter.rst, Isolation sweep, Set
// fence and software clear): the isolation sweep and the software clear of a way. A rising
// bit of iso_i (HN_ISO) starts a sweep over every set; a clr_valid_i pulse (when no clear is
// pending) records a clear of way clr_way_i of set clr_set_i. While either is due, active_o
// pauses the scrubber, and one read is in flight at a time: rd_o in a scrub slot (slot_i)
// reads set_o (the clear's set first), and four cycles later, in its U stage (u_go_i when the
// scrub abandonment rules did not abandon it), a clear read writes its way empty (clr_o) and
// ends the clear; a sweep read searches the kept row (ways with neither word lost) for the
// lowest DIR_EM or DIR_O way owned by an isolated port (with vic_room2_i, mark_o marks it busy
// as a victim), else the lowest other stable way that names an isolated port as a sharer or
// forwarder (drop_o rewrites it without those ports: DIR_F to DIR_S, empty with no sharer
// left). After a mark or a drop the set is read again; a read that finds neither moves the
// sweep to the next set; an abandoned read, or one that found only a way to mark but no room,
// is repeated. Taken slots: while a read is due and none is in flight, take_o (a register)
// lowers the filter's lk_ready_o in one cycle of every SLOT_PERIOD. busy_o / left_o: the
// sweep runs / set visits left (registers, for HN_ISO_SWEEP).
// Latency: a rise in cycle t is seen in t+1; reads at least five cycles apart; at full load
// at most SLOT_PERIOD cycles apart. Handshakes: none (mark_o, drop_o and clr_o are taken in
// their cycle; clr_busy_o is high from the cycle after an accepted clr_valid_i to its clr_o).

module ehn_sf_iso #(
  parameter N_CCP       = 8,
  parameter SF_SETS     = 2048,
  parameter SF_WAYS     = 16,
  parameter ENT_W       = 39,    // entry bits {valid, tag, state, owner, sharers}
  parameter SLOT_PERIOD = 8      // at most one taken slot per SLOT_PERIOD cycles, 2 to 16
) (
  input  wire                       clk,
  input  wire                       rst_n,
  // HN_ISO: coherent ports isolated (level)
  input  wire [          N_CCP-1:0] iso_i,
  // Software clear request (pulse) and its status
  input  wire                       clr_valid_i,
  input  wire [$clog2(SF_SETS)-1:0] clr_set_i,
  input  wire [$clog2(SF_WAYS)-1:0] clr_way_i,
  output wire                       clr_busy_o,
  // L0: a scrub slot is offered in this cycle; take_o lowers lk_ready_o in this cycle
  input  wire                       slot_i,
  output wire                       take_o,
  // U: the read's kept row, and whether the scrub rules let it complete
  input  wire                       u_go_i,
  // Only the state and owner fields of each entry are used.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [  SF_WAYS*ENT_W-1:0] ent_u_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [      2*SF_WAYS-1:0] lost_u_i,
  // Tracker: at least two victim entries neither in use nor claimed (registered)
  input  wire                       vic_room2_i,
  // Own reads due (the scrubber pauses) and the L0 read
  output wire                       active_o,
  output wire                       rd_o,
  output wire [$clog2(SF_SETS)-1:0] set_o,
  // U: mark way mark_oh_o busy and report it, rewrite way drop_oh_o as drop_ent_o (from the
  // way's kept entry wr_ent_i, the entry of the way written in U), or clear way clr_oh_o
  output wire                       mark_o,
  output wire [        SF_WAYS-1:0] mark_oh_o,
  output wire                       drop_o,
  output wire [        SF_WAYS-1:0] drop_oh_o,
  input  wire [          ENT_W-1:0] wr_ent_i,
  output wire [          ENT_W-1:0] drop_ent_o,
  output wire                       clr_o,
  output wire [        SF_WAYS-1:0] clr_oh_o,
  // Sweep status
  output wire                       busy_o,
  output wire [  $clog2(SF_SETS):0] left_o
);

  `include "ehn_defs.vh"

  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam ENT_OW_LSB = N_CCP;
  localparam ENT_ST_LSB = ENT_OW_LSB + CCP_PORT_W;
  localparam ENT_TG_LSB = ENT_ST_LSB + DIR_ST_W;
  localparam LEFT_W = SET_W + 1;
  localparam [LEFT_W-1:0] LEFT_ALL = SF_SETS[LEFT_W-1:0];
  localparam GAP_W = 4;
  localparam [GAP_W-1:0] GAP_MAX = SLOT_PERIOD - 1;
  localparam [GAP_W-1:0] GAP_GO = SLOT_PERIOD - 2;

  generate
    if ((SF_SETS < 2) || (SF_WAYS < 2)) begin : g_bad_param
      $error("ehn_sf_iso: SF_SETS and SF_WAYS must be at least 2");
    end
    if ((SLOT_PERIOD < 2) || (SLOT_PERIOD > 16)) begin : g_bad_period
      $error("ehn_sf_iso: SLOT_PERIOD must be 2 to 16");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Control: rise detect, sets left, the clear request, the one read in flight (L1 to U)
  // -------------------------------------------------------------------------
  reg  [ N_CCP-1:0] iso_q;
  reg  [LEFT_W-1:0] left_q;  // set visits still due; the sweep runs while nonzero
  reg  [ SET_W-1:0] set_q;
  reg               clr_pend_q;  // a clear is due
  reg  [ SET_W-1:0] clr_set_q;
  reg  [ WAY_W-1:0] clr_way_q;
  reg  [       3:0] pipe_q;  // the read in L1, L2, L3, U
  reg               pipe_clr_q;  // ... is the clear's (else the sweep's)
  reg               take_q;
  reg  [ GAP_W-1:0] gap_q;  // cycles since the last taken slot, saturating at GAP_MAX
  wire              rise;
  wire              sweep_on;
  wire              found;
  wire              drop_any;
  wire              u_sweep;
  wire              next_set;  // the sweep read in U completed and found no way to mark or drop
  wire              clr_take;
  wire              take_d;

  assign rise       = |(iso_i & ~iso_q);
  assign sweep_on   = (left_q != {LEFT_W{1'b0}});
  assign active_o   = sweep_on | clr_pend_q;
  assign rd_o       = active_o & slot_i & (pipe_q == 4'd0);
  assign set_o      = clr_pend_q ? clr_set_q : set_q;
  assign u_sweep    = pipe_q[3] & ~pipe_clr_q & u_go_i;
  assign mark_o     = u_sweep & found & vic_room2_i;
  assign drop_o     = u_sweep & drop_any & ~mark_o;
  assign next_set   = u_sweep & ~found & ~drop_any;
  assign clr_o      = pipe_q[3] & pipe_clr_q & u_go_i;
  assign clr_take   = clr_valid_i & ~clr_pend_q;
  assign clr_busy_o = clr_pend_q;
  assign busy_o     = sweep_on;
  assign left_o     = left_q;
  assign take_o     = take_q;
  // Take the next cycle's slot when a read is due then, none is in flight then, and the last
  // taken slot is SLOT_PERIOD cycles back.
  assign take_d     = active_o & (pipe_q[2:0] == 3'd0) & ~rd_o & (gap_q >= GAP_GO) & ~take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iso_q      <= {N_CCP{1'b0}};
      left_q     <= {LEFT_W{1'b0}};
      set_q      <= {SET_W{1'b0}};
      clr_pend_q <= 1'b0;
      pipe_q     <= 4'd0;
      pipe_clr_q <= 1'b0;
      take_q     <= 1'b0;
      gap_q      <= GAP_MAX;
    end else begin
      iso_q      <= iso_i;
      pipe_q     <= {pipe_q[2:0], rd_o};
      take_q     <= take_d;
      gap_q      <= take_q ? {GAP_W{1'b0}} : ((gap_q == GAP_MAX) ? gap_q : gap_q + 1'b1);
      clr_pend_q <= (clr_pend_q & ~clr_o) | clr_take;
      if (rd_o) begin
        pipe_clr_q <= clr_pend_q;
      end
      if (next_set) begin
        set_q <= set_q + {{(SET_W - 1) {1'b0}}, 1'b1};
      end
      // A rise restarts the count from the set in hand: SF_SETS visits cover every set.
      if (rise) begin
        left_q <= LEFT_ALL;
      end else if (next_set) begin
        left_q <= left_q - {{(LEFT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (clr_take) begin
      clr_set_q <= clr_set_i;
      clr_way_q <= clr_way_i;
    end
  end

  // -------------------------------------------------------------------------
  // U: the lowest way owned by an isolated port (DIR_EM or DIR_O, no word lost); the lowest
  // other stable way that names an isolated port as sharer or MESIF forwarder (no word lost);
  // the way a clear empties
  // -------------------------------------------------------------------------
  wire [SF_WAYS-1:0] cand;
  wire [SF_WAYS-1:0] drop_cand;

  genvar way_g;
  genvar port_g;
  generate
    for (way_g = 0; way_g < SF_WAYS; way_g = way_g + 1) begin : g_way
      localparam [WAY_W-1:0] WAY_IDX = way_g;
      wire [  DIR_ST_W-1:0] ent_state = ent_u_i[way_g*ENT_W+ENT_ST_LSB+:DIR_ST_W];
      wire [CCP_PORT_W-1:0] ent_owner = ent_u_i[way_g*ENT_W+ENT_OW_LSB+:CCP_PORT_W];
      wire [     N_CCP-1:0] ent_sharers = ent_u_i[way_g*ENT_W+:N_CCP];
      wire [     N_CCP-1:0] own_iso;
      wire                  good = ~lost_u_i[way_g] & ~lost_u_i[SF_WAYS+way_g];
      wire                  stable;
      for (port_g = 0; port_g < N_CCP; port_g = port_g + 1) begin : g_port
        localparam [CCP_PORT_W-1:0] PORT_IDX = port_g;
        assign own_iso[port_g] = iso_i[port_g] & (ent_owner == PORT_IDX);
      end
      assign cand[way_g] = ((ent_state == DIR_EM) | (ent_state == DIR_O)) & good & (|own_iso);
      assign stable = (ent_state == DIR_S) | (ent_state == DIR_EM) | (ent_state == DIR_O) |
                      (ent_state == DIR_F);
      assign drop_cand[way_g] = stable & good & ~cand[way_g] &
                                ((|(ent_sharers & iso_i)) | ((ent_state == DIR_F) & (|own_iso)));
      assign clr_oh_o[way_g] = (clr_way_q == WAY_IDX);
    end
  endgenerate

  // Only the one-hot lowest candidate is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SF_WAYS-1:0] cand_above;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_first_one #(
    .N(SF_WAYS)
  ) u_first (
    .vec_i  (cand),
    .first_o(mark_oh_o),
    .above_o(cand_above)
  );

  assign found = |cand;

  // Only the one-hot lowest drop candidate is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SF_WAYS-1:0] drop_above;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_first_one #(
    .N(SF_WAYS)
  ) u_first_drop (
    .vec_i  (drop_cand),
    .first_o(drop_oh_o),
    .above_o(drop_above)
  );

  assign drop_any = |drop_cand;

  // The dropped way: the isolated ports leave its sharers; an isolated forwarder leaves a DIR_F
  // line DIR_S with no owner (a clean line, memory current, as PS4 leaves it); a way left with
  // no sharer is empty (as PS5).
  wire [     N_CCP-1:0] wr_sharers = wr_ent_i[N_CCP-1:0] & ~iso_i;
  wire [CCP_PORT_W-1:0] wr_owner = wr_ent_i[ENT_OW_LSB+:CCP_PORT_W];
  wire [  DIR_ST_W-1:0] wr_state = wr_ent_i[ENT_ST_LSB+:DIR_ST_W];
  wire [     N_CCP-1:0] wr_own_iso;
  wire                  wr_fwd_iso = (wr_state == DIR_F) & (|wr_own_iso);

  genvar wp_g;
  generate
    for (wp_g = 0; wp_g < N_CCP; wp_g = wp_g + 1) begin : g_wr_port
      localparam [CCP_PORT_W-1:0] PORT_IDX = wp_g;
      assign wr_own_iso[wp_g] = iso_i[wp_g] & (wr_owner == PORT_IDX);
    end
  endgenerate

  assign drop_ent_o = (wr_sharers == {N_CCP{1'b0}}) ? {ENT_W{1'b0}} : {
    wr_ent_i[ENT_W-1:ENT_TG_LSB],
    wr_fwd_iso ? DIR_S : wr_state,
    wr_fwd_iso ? {CCP_PORT_W{1'b0}} : wr_owner,
    wr_sharers
  };

endmodule
