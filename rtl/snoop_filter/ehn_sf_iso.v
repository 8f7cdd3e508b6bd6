// ehn_sf_iso: isolation sweep of the snoop filter (doc/units/snoop_filter.rst, Isolation
// sweep). A rising bit of iso_i (HN_ISO) starts a sweep over every set; while it runs the
// sweep owns the scrub slots (the scrubber pauses) and keeps one read in flight: rd_o in an L0
// scrub slot reads set_o, and four cycles later (its U stage, u_go_i when the scrub
// abandonment rules did not abandon it) the kept row is searched for the lowest way that is
// valid and not busy (DIR_EM or DIR_O), not poisoned, and whose owner is isolated. With one and
// vic_room2_i, mark_o asks the filter to mark that way (mark_oh_o) busy as a victim and to
// report its line; the set is then read again. A read that finds no such way moves the sweep to
// the next set; one that was abandoned or found no victim room reads the same set again. The
// sweep ends when every set was visited once after the last rise; active_o is high until then.
// Latency: a rise in cycle t is seen in t+1; one read per set visit at least five cycles apart.
// Handshakes: none (slot_i is the filter's scrub slot; mark_o is taken in its cycle).

module ehn_sf_iso (
  clk,
  rst_n,
  iso_i,
  slot_i,
  u_go_i,
  ent_u_i,
  poison_u_i,
  vic_room2_i,
  active_o,
  rd_o,
  set_o,
  mark_o,
  mark_oh_o
);

  parameter N_CCP = 8;
  parameter SF_SETS = 2048;
  parameter SF_WAYS = 16;
  parameter TAG_W = 23;

  `include "ehn_defs.vh"

  localparam SET_W = $clog2(SF_SETS);
  localparam ENT_SH_LSB = 0;
  localparam ENT_OW_LSB = ENT_SH_LSB + N_CCP;
  localparam ENT_ST_LSB = ENT_OW_LSB + CCP_PORT_W;
  localparam ENT_W = ENT_ST_LSB + DIR_ST_W + TAG_W;
  localparam LEFT_W = SET_W + 1;
  localparam [LEFT_W-1:0] LEFT_ALL = SF_SETS[LEFT_W-1:0];

  input wire clk;
  input wire rst_n;
  // HN_ISO: coherent ports isolated (level)
  input wire [N_CCP-1:0] iso_i;
  // L0: a scrub slot is offered in this cycle (lk_ready_o high, no lookup)
  input wire slot_i;
  // U: the sweep read's kept row, and whether the scrub rules let it complete
  input wire u_go_i;
  // Only the state and owner fields of each entry are used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SF_WAYS*ENT_W-1:0] ent_u_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SF_WAYS-1:0] poison_u_i;
  // Tracker: at least two victim entries neither in use nor claimed (registered)
  input wire vic_room2_i;
  // Sweep state and its L0 read
  output wire active_o;
  output wire rd_o;
  output wire [SET_W-1:0] set_o;
  // U: mark way mark_oh_o of the sweep read in U busy and report it
  output wire mark_o;
  output wire [SF_WAYS-1:0] mark_oh_o;

  generate
    if ((SF_SETS < 2) || (SF_WAYS < 2)) begin : g_bad_param
      $error("ehn_sf_iso: SF_SETS and SF_WAYS must be at least 2");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Sweep control: rise detect, sets left to visit, the one read in flight (L1 to U)
  // -------------------------------------------------------------------------
  reg  [ N_CCP-1:0] iso_q;
  reg  [LEFT_W-1:0] left_q;  // set visits still due; the sweep is active while nonzero
  reg  [ SET_W-1:0] set_q;
  reg  [       3:0] pipe_q;  // the sweep read in L1, L2, L3, U
  wire              rise;
  wire              found;
  wire              next_set;  // the read in U completed and found no way to mark

  assign rise     = |(iso_i & ~iso_q);
  assign active_o = (left_q != {LEFT_W{1'b0}});
  assign rd_o     = active_o & slot_i & (pipe_q == 4'd0);
  assign set_o    = set_q;
  assign mark_o   = pipe_q[3] & u_go_i & found & vic_room2_i;
  assign next_set = pipe_q[3] & u_go_i & ~found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iso_q  <= {N_CCP{1'b0}};
      left_q <= {LEFT_W{1'b0}};
      set_q  <= {SET_W{1'b0}};
      pipe_q <= 4'd0;
    end else begin
      iso_q  <= iso_i;
      pipe_q <= {pipe_q[2:0], rd_o};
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

  // -------------------------------------------------------------------------
  // U: the lowest way owned by an isolated port (DIR_EM or DIR_O, not poisoned)
  // -------------------------------------------------------------------------
  wire [SF_WAYS-1:0] cand;

  genvar way_g;
  genvar port_g;
  generate
    for (way_g = 0; way_g < SF_WAYS; way_g = way_g + 1) begin : g_way
      wire [  DIR_ST_W-1:0] ent_state = ent_u_i[way_g*ENT_W+ENT_ST_LSB+:DIR_ST_W];
      wire [CCP_PORT_W-1:0] ent_owner = ent_u_i[way_g*ENT_W+ENT_OW_LSB+:CCP_PORT_W];
      wire [     N_CCP-1:0] own_iso;
      for (port_g = 0; port_g < N_CCP; port_g = port_g + 1) begin : g_port
        localparam [CCP_PORT_W-1:0] PORT_IDX = port_g;
        assign own_iso[port_g] = iso_i[port_g] & (ent_owner == PORT_IDX);
      end
      assign cand[way_g] = ((ent_state == DIR_EM) | (ent_state == DIR_O)) &
                           ~poison_u_i[way_g] & (|own_iso);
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

endmodule
