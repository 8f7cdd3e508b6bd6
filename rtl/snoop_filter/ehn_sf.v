// ehn_sf: inclusive snoop filter: SF_SETS x SF_WAYS set-associative directory in banked
// one-port SRAM, each way a tag word {valid, tag} and a state word with their own SECDED, tree
// pseudo-LRU per set, read-modify-write bypass (doc/units/snoop_filter.rst).
// Lookup (lk_*): one per cycle while lk_ready_o is high; lk_ready_o is low during the reset
// sweep, while the write buffer is full and in a slot taken by the sweep or a software clear
// (at most one cycle in SF_SLOT_PERIOD), and never depends on lk_valid_i. lk_kill_i in the
// cycle after acceptance cancels that lookup (no result, no update).
// Result (rs_*): rs_valid_o exactly SF_LAT = 3 cycles after acceptance; no ready. Ways are
// classed good, recoverable (tag word intact, state word lost or a code cfg_proto_i lacks) or
// tag-lost; only good ways hit, allocate or are victims; rs_rec_* and rs_fence_o report the
// others for the protocol engine's recovery and set fence, flt_dir_tag_o a tag-lost way.
// Update (up_*): exactly one cycle after the rs_valid_o it answers; up_way_i is the result's
// rs_way_o or, with up_recover_i, rs_rec_way_o (written under the way's own tag). Always taken.
// Stages: L0 accept, RAM read; L1 RAM data, SECDED decode, forwarding; L2 classes, tag
// compare, allocation choice, rs_* registered; L3 result out; U update merged into the kept
// row; W row encoded and written (or buffered).
// Scrubber: in a cycle with no lookup, the next set is read through L0-U as a scrub (no
// rs_valid_o); a corrected row is written back at W unless a same-set lookup was ahead of it or
// was accepted in its cycles 1 to 4. Sweep and clear (ehn_sf_iso) use the scrub slots and take
// slots under load. Faults pulse with rs_valid_o for a lookup, else from a scrub's write on.
// Victims: up_evict_i marks a way busy; ev_valid_o / ev_line_o report a victim or recovered
// line in the W cycle. Injection: inj_sf_sgl_i / inj_sf_dbl_i flip one / two data bits of way
// inj_way_i's state or tag word (inj_tag_i) in the next accepted lookup's read.

module ehn_sf (
  clk,
  rst_n,
  lk_valid_i,
  lk_ready_o,
  lk_line_i,
  lk_side_i,
  lk_kill_i,
  rs_valid_o,
  rs_side_o,
  rs_hit_o,
  rs_way_o,
  rs_alloc_ok_o,
  rs_state_o,
  rs_owner_o,
  rs_sharers_o,
  rs_rec_o,
  rs_rec_way_o,
  rs_rec_live_o,
  rs_rec_hit_o,
  rs_rec_tag_o,
  rs_rec_state_o,
  rs_fence_o,
  rs_vic_ok_o,
  rs_busy_any_o,
  up_valid_i,
  up_way_i,
  up_state_i,
  up_owner_i,
  up_sharers_i,
  up_evict_i,
  up_recover_i,
  ev_valid_o,
  ev_line_o,
  flt_corr_o,
  flt_uncorr_o,
  inj_sf_sgl_i,
  inj_sf_dbl_i,
  inj_way_i,
  inj_tag_i,
  inj_st_i,
  sf_inj_done_o,
  iso_i,
  vic_room2_i,
  vic_claim_o,
  cfg_proto_i,
  flt_dir_tag_o,
  flt_dir_set_o,
  flt_dir_way_o,
  clr_valid_i,
  clr_set_i,
  clr_way_i,
  clr_busy_o,
  sf_iso_busy_o,
  sf_iso_left_o
);

  parameter N_CCP = 8;  // coherent ports: sharer-vector width, 1 to 16
  parameter SF_SETS = 2048;  // sets, power of 2, 16 to 4096
  parameter SF_WAYS = 16;  // ways, power of 2, 2 to 16
  parameter PA_W = 40;  // physical address width, 32 to 52
  parameter SIDE_W = 24;  // lookup sideband carried to the result

  `include "ehn_defs.vh"
  `include "ehn_secded.vh"

  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam WAY_W = $clog2(SF_WAYS);
  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = LINE_W - SET_W;
  // Decoded entry {valid, tag, state, owner, sharers}; stored as a state word {state, owner,
  // sharers} and a tag word {tag, valid}, each with its own check bits; PLRU bits per set.
  localparam META_W = DIR_ST_W + CCP_PORT_W + N_CCP;
  localparam ENT_W = META_W + TAG_W + 1;
  localparam ENT_ST_LSB = N_CCP + CCP_PORT_W;
  localparam ENT_TG_LSB = ENT_ST_LSB + DIR_ST_W;
  localparam PLRU_W = SF_WAYS - 1;
  localparam PLRU_DW = (PLRU_W < EHN_SECDED_MIN_K) ? EHN_SECDED_MIN_K : PLRU_W;
  localparam META_ECC = ehn_secded_ecc_w(META_W);
  localparam TAGV_ECC = ehn_secded_ecc_w(TAG_W + 1);
  localparam PLRU_ECC = ehn_secded_ecc_w(PLRU_DW);
  localparam META_CW = META_W + META_ECC;
  localparam WAY_CW = META_CW + TAG_W + 1 + TAGV_ECC;
  localparam PLRU_CW = PLRU_DW + PLRU_ECC;
  localparam ROW_W = SF_WAYS * WAY_CW + PLRU_CW;  // stored row
  localparam ENTS_W = SF_WAYS * ENT_W;  // decoded entries of a row
  localparam SF_BANKS = 8;
  localparam SF_WB_DEPTH = 8;
  localparam SF_SLOT_PERIOD = 8;  // at most one lookup slot in 8 taken by the sweep or a clear

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  // Lookup from the tracker
  input wire lk_valid_i;
  output wire lk_ready_o;
  input wire [LINE_W-1:0] lk_line_i;  // line address
  input wire [SIDE_W-1:0] lk_side_i;  // carried unchanged to rs_side_o
  input wire lk_kill_i;  // cancels the lookup accepted last cycle
  // Result to the protocol engine
  output reg rs_valid_o;
  output reg [SIDE_W-1:0] rs_side_o;
  output reg rs_hit_o;  // a valid way holds the line
  output reg [WAY_W-1:0] rs_way_o;  // hit way; on a miss the way to allocate
  output reg rs_alloc_ok_o;  // miss with an empty way
  output reg [DIR_ST_W-1:0] rs_state_o;  // DIR_I on a miss
  output reg [CCP_PORT_W-1:0] rs_owner_o;  // owner (DIR_EM, DIR_O) or forwarder (DIR_F)
  output reg [N_CCP-1:0] rs_sharers_o;  // holders, owner included
  // Directory errors: the lowest recoverable way (tag word intact, state word lost or corrupt)
  output reg rs_rec_o;  // the set has a recoverable way
  output reg [WAY_W-1:0] rs_rec_way_o;  // the lowest one
  output reg rs_rec_live_o;  // its valid bit: it held a line
  output reg rs_rec_hit_o;  // it holds the lookup's line (valid, same tag)
  output reg [TAG_W-1:0] rs_rec_tag_o;  // its tag
  output reg rs_rec_state_o;  // its state word decoded to a corrupt code (DIR_STATE)
  output reg rs_fence_o;  // the set has a tag-lost way
  output reg rs_vic_ok_o;  // miss without an empty way: rs_way_o is an eligible victim
  output reg rs_busy_any_o;  // some way of the set is busy (being evicted)
  // Update from the protocol engine
  input wire up_valid_i;
  input wire [WAY_W-1:0] up_way_i;
  input wire [DIR_ST_W-1:0] up_state_i;  // DIR_I empties the way
  input wire [CCP_PORT_W-1:0] up_owner_i;
  input wire [N_CCP-1:0] up_sharers_i;
  input wire up_evict_i;  // mark way up_way_i busy (victim); state, owner, sharers ignored
  input wire up_recover_i;  // up_way_i is recoverable: written under its own tag, line reported
  // Evicted line, the cycle after an up_evict_i or up_recover_i update (to the victim entries)
  output reg ev_valid_o;
  output reg [LINE_W-1:0] ev_line_o;
  // Fault events, one-cycle pulses
  output reg flt_corr_o;  // a lookup's read had a corrected error
  output reg flt_uncorr_o;  // a lookup's read had an uncorrectable error
  // Error injection (HN_ERRINJ SF_SGL / SF_DBL from the safety manager), levels in, pulse out
  input wire inj_sf_sgl_i;  // flip one bit of the next lookup's read
  input wire inj_sf_dbl_i;  // flip two bits of the next lookup's read (wins over inj_sf_sgl_i)
  input wire [WAY_W-1:0] inj_way_i;  // the way whose word is flipped
  input wire inj_tag_i;  // 1: its tag word, 0: its state word
  input wire inj_st_i;  // state word: 1 its state bits, 0 its sharer bits
  output wire sf_inj_done_o;  // the injection was applied to a lookup now in L2
  // Isolation sweep: HN_ISO (level); victim room from the tracker (registered); a way marked
  // busy by the sweep claims a victim entry (pulse, in the U cycle of the marking read)
  input wire [N_CCP-1:0] iso_i;
  input wire vic_room2_i;
  output wire vic_claim_o;
  // HN_MODE.PROTO: the state codes that exist
  input wire [PROTO_W-1:0] cfg_proto_i;
  // DIR_TAG: a lookup (with rs_valid_o) or a scrub or clear read found a tag-lost way
  output reg flt_dir_tag_o;
  output reg [SET_W-1:0] flt_dir_set_o;
  output reg [WAY_W-1:0] flt_dir_way_o;  // the lowest tag-lost way
  // Software clear of a way (HN_SF_CLR): request pulse, pending or in flight
  input wire clr_valid_i;
  input wire [SET_W-1:0] clr_set_i;
  input wire [WAY_W-1:0] clr_way_i;
  output wire clr_busy_o;
  // Isolation sweep status (HN_ISO_SWEEP): running, set visits left
  output wire sf_iso_busy_o;
  output wire [SET_W:0] sf_iso_left_o;

  // -------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------
  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_sf: N_CCP must be 1 to 16");
    end
    if (SF_SETS < 16 || SF_SETS > 4096 || (1 << SET_W) != SF_SETS) begin : g_bad_sets
      $error("ehn_sf: SF_SETS must be a power of 2 from 16 to 4096");
    end
    if (SF_WAYS < 2 || SF_WAYS > 16 || (1 << WAY_W) != SF_WAYS) begin : g_bad_ways
      $error("ehn_sf: SF_WAYS must be a power of 2 from 2 to 16");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_sf: PA_W must be 32 to 52");
    end
    if (SIDE_W < 1) begin : g_bad_side_w
      $error("ehn_sf: SIDE_W must be at least 1");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Stage registers (declared first: forwarding reads later stages)
  // -------------------------------------------------------------------------
  // L1: lookup accepted last cycle, RAM data arriving
  reg                  sf_valid_l1_q;
  reg  [   LINE_W-1:0] sf_line_l1_q;
  reg  [   SIDE_W-1:0] sf_side_l1_q;
  // L2: decoded row (forwarded where needed), tag compare
  reg                  sf_valid_l2_q;
  reg  [   LINE_W-1:0] sf_line_l2_q;
  reg  [   SIDE_W-1:0] sf_side_l2_q;
  reg  [   ENTS_W-1:0] sf_ent_l2_q;
  reg  [   PLRU_W-1:0] sf_plru_l2_q;
  reg  [2*SF_WAYS-1:0] sf_lost_l2_q;  // lost words: state word [w], tag word [SF_WAYS+w]
  reg                  sf_corr_l2_q;
  reg                  sf_uncorr_l2_q;
  reg                  sf_same1_l2_q;  // same set as the lookup one stage ahead (now L3)
  reg                  sf_same2_l2_q;  // same set as the lookup two stages ahead (now U)
  // L3: result presented (rs_* registers), row kept for the update
  reg  [   LINE_W-1:0] sf_line_l3_q;
  reg  [   ENTS_W-1:0] sf_ent_l3_q;
  reg  [   PLRU_W-1:0] sf_plru_l3_q;
  reg  [2*SF_WAYS-1:0] sf_lost_l3_q;
  reg                  sf_same1_l3_q;  // same set as the lookup one stage ahead (now U)
  // U: update arriving
  reg                  sf_valid_u_q;
  reg  [   LINE_W-1:0] sf_line_u_q;
  reg  [   ENTS_W-1:0] sf_ent_u_q;
  reg  [   PLRU_W-1:0] sf_plru_u_q;
  reg  [2*SF_WAYS-1:0] sf_lost_u_q;
  reg  [    WAY_W-1:0] sf_way_u_q;  // its result's way (hit, offered empty way or victim)
  // W: updated row, encoded and written
  reg                  sf_valid_w_q;
  reg  [    SET_W-1:0] sf_set_w_q;
  reg  [   ENTS_W-1:0] sf_ent_w_q;
  reg  [   PLRU_W-1:0] sf_plru_w_q;
  reg  [2*SF_WAYS-1:0] sf_lost_w_q;

  // Row storage
  wire                 st_busy;
  wire                 st_full;
  wire [    ROW_W-1:0] st_rd_row;
  wire [    ROW_W-1:0] st_wr_row;
  wire [    ROW_W-1:0] st_empty_row;

  // Scrub slot: a read issued in L0 in a cycle without a lookup, carried to U
  reg  [    SET_W-1:0] sc_set_q;  // next set to scrub
  reg                  sc_l1_q;
  reg                  sc_l2_q;
  reg                  sc_l3_q;
  reg                  sc_u_q;
  reg                  sc_abort_l2_q;  // a same-set lookup is ahead of it or accepted behind it
  reg                  sc_abort_l3_q;
  reg                  sc_abort_u_q;
  reg                  sc_corr_l3_q;  // its read had a corrected / uncorrectable error
  reg                  sc_uncorr_l3_q;
  reg                  sc_corr_u_q;
  reg                  sc_uncorr_u_q;
  reg                  sc_pend_corr_q;  // a scrub report waiting for a cycle with no result
  reg                  sc_pend_uncorr_q;
  reg                  sc_pend_tag_q;  // a scrub's DIR_TAG report waiting, with its set and way
  reg  [    SET_W-1:0] sc_pend_tag_set_q;
  reg  [    WAY_W-1:0] sc_pend_tag_way_q;
  wire                 sc_rep_tag_u;  // the scrub or clear read in U found a tag-lost way
  wire [    WAY_W-1:0] sc_tag_way_u;  // ... the lowest one
  wire                 sc_wr_u;  // the scrub in U writes its corrected row back
  wire                 sc_rep_uncorr_u;  // the scrub in U reports an uncorrectable error

  // Update merged in stage U (the newest row of its set), forwarded to earlier stages
  wire                 up_wr_u;
  reg  [   ENTS_W-1:0] up_ent_u;
  reg  [2*SF_WAYS-1:0] up_lost_u;
  wire [   PLRU_W-1:0] up_plru_u;

  // -------------------------------------------------------------------------
  // L0: accept and read
  // -------------------------------------------------------------------------
  // The bank read enable rd_en is a function of registers. A slot taken by the sweep or a
  // clear (sw_take, a register) lowers lk_ready_o for one cycle and gives its read to them.
  wire                 sw_take;
  wire                 rd_en = !st_busy && !st_full;
  assign lk_ready_o = rd_en && !sw_take;

  wire             lk_fire = lk_valid_i && lk_ready_o;
  // A scrub read takes every slot that rd_en offers and no lookup takes; it never delays a
  // lookup. lk_fire selects the read address, a 2-input multiplexer in front of the bank
  // address. While an isolation sweep runs or a clear is due they own the scrub slots and
  // keep one read in flight; the scrubber pauses (no scrub read of another set may overwrite
  // a row they mark).
  wire             sc_slot = rd_en && (!lk_valid_i || sw_take);
  wire             sw_active;
  wire             sw_rd;
  wire [SET_W-1:0] sw_set;
  wire             sc_own = sc_slot && !sw_active;
  wire             sc_fire = sc_own || sw_rd;
  wire [SET_W-1:0] sc_rd_set = sw_active ? sw_set : sc_set_q;
  wire [SET_W-1:0] rd_set_l0 = lk_fire ? lk_line_i[SET_W-1:0] : sc_rd_set;
  // Scrub counter: the next set in order, wrapping from SF_SETS - 1 to 0.
  wire [SET_W-1:0] sc_set_d = sc_set_q + {{(SET_W - 1) {1'b0}}, sc_own};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_valid_l1_q <= 1'b0;
      sc_l1_q       <= 1'b0;
      sc_set_q      <= {SET_W{1'b0}};
    end else begin
      sf_valid_l1_q <= lk_fire;
      sc_l1_q       <= sc_fire;
      sc_set_q      <= sc_set_d;
    end
  end

  always @(posedge clk) begin
    // A scrub's line is its set; the tag bits and sideband of a scrub are never used.
    if (rd_en) begin
      sf_line_l1_q <= {lk_line_i[LINE_W-1:SET_W], rd_set_l0};
      sf_side_l1_q <= lk_side_i;
    end
  end

  ehn_sf_store #(
    .SETS    (SF_SETS),
    .BANKS   (SF_BANKS),
    .ROW_W   (ROW_W),
    .WB_DEPTH(SF_WB_DEPTH)
  ) u_store (
    .clk        (clk),
    .rst_n      (rst_n),
    .empty_row_i(st_empty_row),
    .busy_o     (st_busy),
    .rd_valid_i (rd_en),
    .rd_set_i   (rd_set_l0),
    .rd_row_o   (st_rd_row),
    .wr_valid_i (sf_valid_w_q),
    .wr_set_i   (sf_set_w_q),
    .wr_row_i   (st_wr_row),
    .full_o     (st_full)
  );

  // Row written by the reset sweep: every way {valid 0, tag 0, DIR_I, owner 0, no sharers},
  // PLRU 0.
  ehn_sf_row_enc #(
    .WAYS    (SF_WAYS),
    .META_W  (META_W),
    .TAG_W   (TAG_W),
    .PLRU_W  (PLRU_W),
    .META_ECC(META_ECC),
    .TAGV_ECC(TAGV_ECC),
    .PLRU_ECC(PLRU_ECC),
    .ROW_W   (ROW_W)
  ) u_empty_enc (
    .ent_i ({ENTS_W{1'b0}}),
    .plru_i({PLRU_W{1'b0}}),
    .lost_i({(2 * SF_WAYS) {1'b0}}),
    .row_o (st_empty_row)
  );

  // -------------------------------------------------------------------------
  // Error injection: an XOR mask on the row read, in front of the L1 decoder
  // -------------------------------------------------------------------------
  wire [ROW_W-1:0] rd_row_l1;

  ehn_sf_inj #(
    .ROW_W  (ROW_W),
    .WAYS   (SF_WAYS),
    .WAY_CW (WAY_CW),
    .META_CW(META_CW),
    .ST_OFF (META_W - DIR_ST_W)
  ) u_inj (
    .clk       (clk),
    .rst_n     (rst_n),
    .lk_fire_i (lk_fire),
    .lk_kill_i (lk_kill_i),
    .inj_sgl_i (inj_sf_sgl_i),
    .inj_dbl_i (inj_sf_dbl_i),
    .inj_way_i (inj_way_i),
    .inj_tag_i (inj_tag_i),
    .inj_st_i  (inj_st_i),
    .row_i     (st_rd_row),
    .row_o     (rd_row_l1),
    .inj_done_o(sf_inj_done_o)
  );

  // -------------------------------------------------------------------------
  // L1: decode, forwarding of updates newer than the row read
  // -------------------------------------------------------------------------
  wire [    SET_W-1:0] set_l1 = sf_line_l1_q[SET_W-1:0];
  wire [   ENTS_W-1:0] dec_ent_l1;
  wire [   PLRU_W-1:0] dec_plru_l1;
  wire [2*SF_WAYS-1:0] dec_lost_l1;
  wire                 dec_corr_l1;
  wire                 dec_uncorr_l1;

  ehn_sf_row_dec #(
    .WAYS    (SF_WAYS),
    .META_W  (META_W),
    .TAG_W   (TAG_W),
    .PLRU_W  (PLRU_W),
    .META_ECC(META_ECC),
    .TAGV_ECC(TAGV_ECC),
    .PLRU_ECC(PLRU_ECC),
    .ROW_W   (ROW_W)
  ) u_dec (
    .row_i   (rd_row_l1),
    .ent_o   (dec_ent_l1),
    .plru_o  (dec_plru_l1),
    .lost_o  (dec_lost_l1),
    .corr_o  (dec_corr_l1),
    .uncorr_o(dec_uncorr_l1)
  );

  // The update being merged in U (lookup 3 ahead) is newer than the row in W (4 ahead),
  // which is newer than the RAM or write-buffer row read in L0 (5 or more ahead).
  wire                 fwd_up_l1 = up_wr_u && (sf_line_u_q[SET_W-1:0] == set_l1);
  wire                 fwd_w_l1 = sf_valid_w_q && (sf_set_w_q == set_l1);

  reg  [   ENTS_W-1:0] row_ent_l1;
  reg  [   PLRU_W-1:0] row_plru_l1;
  reg  [2*SF_WAYS-1:0] row_lost_l1;

  always @* begin
    row_ent_l1  = dec_ent_l1;
    row_plru_l1 = dec_plru_l1;
    row_lost_l1 = dec_lost_l1;
    if (fwd_up_l1) begin
      row_ent_l1  = up_ent_u;
      row_plru_l1 = up_plru_u;
      row_lost_l1 = up_lost_u;
    end else if (fwd_w_l1) begin
      row_ent_l1  = sf_ent_w_q;
      row_plru_l1 = sf_plru_w_q;
      row_lost_l1 = sf_lost_w_q;
    end
  end

  // Scrub hazards. Ahead of the scrub in L1: a live lookup of its set in L2, L3 or U (its
  // update may be missing from the row read) or a write of its set in W (issued after the
  // read). Behind it: a lookup of its set accepted after its read, seen in L1 while the scrub
  // is in L2, L3 or U, or in L0 while the scrub is in U. Either abandons the scrub; the
  // compares are those of the forwarding and reach only scrub registers and the W enable.
  wire same_l2_l1 = (set_l1 == sf_line_l2_q[SET_W-1:0]);
  wire same_l3_l1 = (set_l1 == sf_line_l3_q[SET_W-1:0]);
  wire same_u_l1 = (set_l1 == sf_line_u_q[SET_W-1:0]);
  wire sc_ahead_l1 = (sf_valid_l2_q && same_l2_l1) || (rs_valid_o && same_l3_l1)
                     || (sf_valid_u_q && same_u_l1) || fwd_w_l1;
  wire sc_behind_l2 = sf_valid_l1_q && same_l2_l1;
  wire sc_behind_l3 = sf_valid_l1_q && same_l3_l1;
  wire sc_behind_u = (sf_valid_l1_q && same_u_l1)
                     || (lk_fire && (lk_line_i[SET_W-1:0] == sf_line_u_q[SET_W-1:0]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_valid_l2_q <= 1'b0;
      sc_l2_q       <= 1'b0;
    end else begin
      sf_valid_l2_q <= sf_valid_l1_q && !lk_kill_i;
      sc_l2_q       <= sc_l1_q;
    end
  end

  // A scrub occupies a slot no lookup has, so it shares the lookup stage registers; every use
  // of a same-set compare is gated by the lookup valid bit of the stage it compares with.
  always @(posedge clk) begin
    if (sc_l1_q) begin
      sc_abort_l2_q <= sc_ahead_l1;
    end
    if (sf_valid_l1_q || sc_l1_q) begin
      sf_line_l2_q   <= sf_line_l1_q;
      sf_side_l2_q   <= sf_side_l1_q;
      sf_ent_l2_q    <= row_ent_l1;
      sf_plru_l2_q   <= row_plru_l1;
      sf_lost_l2_q   <= row_lost_l1;
      sf_corr_l2_q   <= dec_corr_l1;
      sf_uncorr_l2_q <= dec_uncorr_l1;
      sf_same1_l2_q  <= same_l2_l1;
      sf_same2_l2_q  <= same_l3_l1;
    end
  end

  // -------------------------------------------------------------------------
  // L2: tag compare, allocation choice
  // -------------------------------------------------------------------------
  // The two lookups ahead (in L3 and U) have results but their updates are not in this row.
  // The way each of them hit, allocates or evicts is neither offered as empty nor chosen as a
  // victim; their updates reach the kept row below.
  wire [SF_WAYS-1:0] excl_l3_l2 = ({{(SF_WAYS - 1) {1'b0}}, 1'b1} << rs_way_o)
                                  & {SF_WAYS{sf_same1_l2_q && rs_valid_o}};
  wire [SF_WAYS-1:0] excl_u_l2  = ({{(SF_WAYS - 1) {1'b0}}, 1'b1} << sf_way_u_q)
                                  & {SF_WAYS{sf_same2_l2_q && sf_valid_u_q}};

  // The two lookups behind (in L1, and accepted in L0 now) read the row before this lookup's
  // update: their lines are not chosen as this lookup's victim.
  wire bh1_l2 = sf_valid_l1_q && same_l2_l1;
  wire bh0_l2 = lk_fire && (lk_line_i[SET_W-1:0] == sf_line_l2_q[SET_W-1:0]);

  wire mt_hit;
  wire [WAY_W-1:0] mt_way;
  wire mt_alloc_ok;
  wire mt_vic_ok;
  wire mt_busy_any;
  wire [DIR_ST_W-1:0] mt_state;
  wire [CCP_PORT_W-1:0] mt_owner;
  wire [N_CCP-1:0] mt_sharers;
  wire mt_rec;
  wire [WAY_W-1:0] mt_rec_way;
  wire mt_rec_live;
  wire mt_rec_hit;
  wire [TAG_W-1:0] mt_rec_tag;
  wire mt_rec_state;
  wire mt_fence;
  wire [WAY_W-1:0] mt_fence_way;

  ehn_sf_match #(
    .N_CCP(N_CCP),
    .WAYS (SF_WAYS),
    .TAG_W(TAG_W),
    .ENT_W(ENT_W),
    .WAY_W(WAY_W)
  ) u_match (
    .ent_i      (sf_ent_l2_q),
    .lost_i     (sf_lost_l2_q),
    .mode_i     (cfg_proto_i),
    .excl_i     (excl_l3_l2 | excl_u_l2),
    .plru_i     (sf_plru_l2_q),
    .tag_i      (sf_line_l2_q[LINE_W-1:SET_W]),
    .bh1_valid_i(bh1_l2),
    .bh1_tag_i  (sf_line_l1_q[LINE_W-1:SET_W]),
    .bh0_valid_i(bh0_l2),
    .bh0_tag_i  (lk_line_i[LINE_W-1:SET_W]),
    .hit_o      (mt_hit),
    .way_o      (mt_way),
    .alloc_ok_o (mt_alloc_ok),
    .vic_ok_o   (mt_vic_ok),
    .busy_any_o (mt_busy_any),
    .state_o    (mt_state),
    .owner_o    (mt_owner),
    .sharers_o  (mt_sharers),
    .rec_o      (mt_rec),
    .rec_way_o  (mt_rec_way),
    .rec_live_o (mt_rec_live),
    .rec_hit_o  (mt_rec_hit),
    .rec_tag_o  (mt_rec_tag),
    .rec_state_o(mt_rec_state),
    .fence_o    (mt_fence),
    .fence_way_o(mt_fence_way)
  );

  // Kept row: the update being merged now (lookup 2 ahead, same set) replaces it.
  wire             fwd_up_l2 = up_wr_u && sf_same2_l2_q;

  // Fault pulses. A cycle with a result carries that lookup's report only. A scrub's report
  // (decided in its U) goes out in the first cycle with no result, from its write on; until
  // then it waits in sc_pend_*_q, where a second scrub report of the same kind merges with it.
  wire             sc_corr_any = sc_wr_u || sc_pend_corr_q;
  wire             sc_uncorr_any = sc_rep_uncorr_u || sc_pend_uncorr_q;
  // DIR_TAG: a lookup's own report, else a completed scrub or clear read's (the older pending
  // one first; a newer one while one is pending is merged into it, keeping its set and way).
  wire             sc_tag_any = sc_rep_tag_u || sc_pend_tag_q;
  wire [SET_W-1:0] sc_tag_set = sc_pend_tag_q ? sc_pend_tag_set_q : sf_line_u_q[SET_W-1:0];
  wire [WAY_W-1:0] sc_tag_way = sc_pend_tag_q ? sc_pend_tag_way_q : sc_tag_way_u;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid_o       <= 1'b0;
      flt_corr_o       <= 1'b0;
      flt_uncorr_o     <= 1'b0;
      sc_pend_corr_q   <= 1'b0;
      sc_pend_uncorr_q <= 1'b0;
      sc_l3_q          <= 1'b0;
      flt_dir_tag_o    <= 1'b0;
      sc_pend_tag_q    <= 1'b0;
    end else begin
      rs_valid_o       <= sf_valid_l2_q;
      flt_corr_o       <= sf_valid_l2_q ? sf_corr_l2_q : sc_corr_any;
      flt_uncorr_o     <= sf_valid_l2_q ? sf_uncorr_l2_q : sc_uncorr_any;
      sc_pend_corr_q   <= sf_valid_l2_q && sc_corr_any;
      sc_pend_uncorr_q <= sf_valid_l2_q && sc_uncorr_any;
      sc_l3_q          <= sc_l2_q;
      flt_dir_tag_o    <= sf_valid_l2_q ? mt_fence : sc_tag_any;
      sc_pend_tag_q    <= sf_valid_l2_q && sc_tag_any;
    end
  end

  always @(posedge clk) begin
    if (sf_valid_l2_q || sc_tag_any) begin
      flt_dir_set_o <= sf_valid_l2_q ? sf_line_l2_q[SET_W-1:0] : sc_tag_set;
      flt_dir_way_o <= sf_valid_l2_q ? mt_fence_way : sc_tag_way;
    end
    if (sf_valid_l2_q && sc_tag_any) begin
      sc_pend_tag_set_q <= sc_tag_set;
      sc_pend_tag_way_q <= sc_tag_way;
    end
  end

  always @(posedge clk) begin
    if (sc_l2_q) begin
      sc_abort_l3_q  <= sc_abort_l2_q || sc_behind_l2;
      sc_corr_l3_q   <= sf_corr_l2_q;
      sc_uncorr_l3_q <= sf_uncorr_l2_q;
    end
    if (sf_valid_l2_q) begin
      rs_side_o      <= sf_side_l2_q;
      rs_hit_o       <= mt_hit;
      rs_way_o       <= mt_way;
      rs_alloc_ok_o  <= mt_alloc_ok;
      rs_state_o     <= mt_state;
      rs_owner_o     <= mt_owner;
      rs_sharers_o   <= mt_sharers;
      rs_rec_o       <= mt_rec;
      rs_rec_way_o   <= mt_rec_way;
      rs_rec_live_o  <= mt_rec_live;
      rs_rec_hit_o   <= mt_rec_hit;
      rs_rec_tag_o   <= mt_rec_tag;
      rs_rec_state_o <= mt_rec_state;
      rs_fence_o     <= mt_fence;
      rs_vic_ok_o    <= mt_vic_ok;
      rs_busy_any_o  <= mt_busy_any;
    end
    if (sf_valid_l2_q || sc_l2_q) begin
      sf_line_l3_q  <= sf_line_l2_q;
      sf_ent_l3_q   <= fwd_up_l2 ? up_ent_u : sf_ent_l2_q;
      sf_plru_l3_q  <= fwd_up_l2 ? up_plru_u : sf_plru_l2_q;
      sf_lost_l3_q  <= fwd_up_l2 ? up_lost_u : sf_lost_l2_q;
      sf_same1_l3_q <= sf_same1_l2_q;
    end
  end

  // -------------------------------------------------------------------------
  // L3: result out; kept row moves to U
  // -------------------------------------------------------------------------
  // The update being merged now (lookup 1 ahead, same set) replaces the kept row.
  wire fwd_up_l3 = up_wr_u && sf_same1_l3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_valid_u_q <= 1'b0;
      sc_u_q       <= 1'b0;
    end else begin
      sf_valid_u_q <= rs_valid_o;
      sc_u_q       <= sc_l3_q;
    end
  end

  always @(posedge clk) begin
    if (sc_l3_q) begin
      sc_abort_u_q  <= sc_abort_l3_q || sc_behind_l3;
      sc_corr_u_q   <= sc_corr_l3_q;
      sc_uncorr_u_q <= sc_uncorr_l3_q;
    end
    if (rs_valid_o || sc_l3_q) begin
      sf_line_u_q <= sf_line_l3_q;
      sf_ent_u_q  <= fwd_up_l3 ? up_ent_u : sf_ent_l3_q;
      sf_plru_u_q <= fwd_up_l3 ? up_plru_u : sf_plru_l3_q;
      sf_lost_u_q <= fwd_up_l3 ? up_lost_u : sf_lost_l3_q;
    end
    if (rs_valid_o) begin
      sf_way_u_q <= rs_way_o;
    end
  end

  // -------------------------------------------------------------------------
  // U: merge the update into the kept row
  // -------------------------------------------------------------------------
  assign up_wr_u = sf_valid_u_q && up_valid_i;

  // One-hot of the update's way.
  wire [SF_WAYS-1:0] up_way_oh;

  genvar uw_g;
  generate
    for (uw_g = 0; uw_g < SF_WAYS; uw_g = uw_g + 1) begin : g_up_oh
      localparam [WAY_W-1:0] WAY_IDX = uw_g;
      assign up_way_oh[uw_g] = (up_way_i == WAY_IDX);
    end
  endgenerate

  // The way written in U: the update's, or in a scrub slot the way the isolation sweep marks
  // or rewrites or the way a software clear empties (none for a plain scrub). An update and a
  // scrub slot never meet: a scrub slot has no result, so no update.
  wire sw_mark;
  wire [SF_WAYS-1:0] sw_mark_oh;
  wire sw_drop;
  wire [SF_WAYS-1:0] sw_drop_oh;
  wire [ENT_W-1:0] sw_drop_ent;
  wire sw_clr;
  wire [SF_WAYS-1:0] sw_clr_oh;
  wire [SF_WAYS-1:0] u_way_oh = sc_u_q ?
      ((sw_mark_oh & {SF_WAYS{sw_mark}}) | (sw_drop_oh & {SF_WAYS{sw_drop}}) |
       (sw_clr_oh & {SF_WAYS{sw_clr}})) : up_way_oh;

  // Kept entry of the written way (AND-OR over the ways): an eviction or a sweep's mark keeps
  // its valid bit, tag, owner and sharers and gives its state the busy form; a recovery keeps
  // its tag.
  reg [ENT_W-1:0] up_old_ent;
  integer vw_i;

  always @* begin
    up_old_ent = {ENT_W{1'b0}};
    for (vw_i = 0; vw_i < SF_WAYS; vw_i = vw_i + 1) begin
      up_old_ent = up_old_ent | (sf_ent_u_q[vw_i*ENT_W+:ENT_W] & {ENT_W{u_way_oh[vw_i]}});
    end
  end

  wire [   TAG_W-1:0] up_old_tag = up_old_ent[ENT_TG_LSB+:TAG_W];
  wire [DIR_ST_W-1:0] up_old_state = up_old_ent[ENT_ST_LSB+:DIR_ST_W];
  wire [DIR_ST_W-1:0] up_busy_state;
  // The base state and the busy flag of the victim are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIR_ST_W-1:0] up_old_base;
  wire                up_old_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_dir_busy u_busy (
    .state_i  (up_old_state),
    .mesif_i  (1'b0),           // busy_o and is_busy_o do not depend on the mode
    .busy_o   (up_busy_state),
    .base_o   (up_old_base),
    .is_busy_o(up_old_busy)
  );

  // Entry written: a clear's empty way; the sweep's rewrite; a busy mark (eviction, sweep); the
  // update's fields under the lookup's tag, or under the way's own tag for a recovery. valid
  // follows the state.
  wire             up_st_valid = (up_state_i != DIR_I);
  wire [TAG_W-1:0] up_tag = up_recover_i ? up_old_tag : sf_line_u_q[LINE_W-1:SET_W];
  reg  [ENT_W-1:0] up_ent;

  always @* begin
    if (sc_u_q) begin
      up_ent = sw_clr ? {ENT_W{1'b0}} : sw_drop ? sw_drop_ent :
          {up_old_ent[ENT_W-1:ENT_TG_LSB], up_busy_state, up_old_ent[ENT_ST_LSB-1:0]};
    end else if (up_evict_i) begin
      up_ent = {up_old_ent[ENT_W-1:ENT_TG_LSB], up_busy_state, up_old_ent[ENT_ST_LSB-1:0]};
    end else begin
      up_ent = {up_st_valid, up_tag, up_state_i, up_owner_i, up_sharers_i};
    end
  end

  integer way_i;

  always @* begin
    up_ent_u  = sf_ent_u_q;
    up_lost_u = sf_lost_u_q & ~{u_way_oh, u_way_oh};
    for (way_i = 0; way_i < SF_WAYS; way_i = way_i + 1) begin
      if (u_way_oh[way_i]) begin
        up_ent_u[way_i*ENT_W+:ENT_W] = up_ent;
      end
    end
  end

  ehn_sf_plru_touch #(
    .WAYS(SF_WAYS)
  ) u_touch (
    .plru_i(sf_plru_u_q),
    .way_i (up_way_i),
    .plru_o(up_plru_u)
  );

  // Scrub in U: the slot has no lookup, so up_wr_u is low and W is free. Its row (corrected
  // by the decode, lost words kept uncorrectable) is written back when the read had a
  // corrected error and no hazard abandoned it; an abandoned scrub reports nothing.
  wire sc_go_u = sc_u_q && !sc_abort_u_q && !sc_behind_u;
  assign sc_wr_u         = sc_go_u && sc_corr_u_q;
  assign sc_rep_uncorr_u = sc_go_u && sc_uncorr_u_q;
  assign sc_rep_tag_u    = sc_go_u && (|sf_lost_u_q[2*SF_WAYS-1:SF_WAYS]);

  // Only the index of the lowest tag-lost way is used (its presence is sc_rep_tag_u's OR).
  /* verilator lint_off UNUSEDSIGNAL */
  wire sc_tag_any_u;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_prio_enc #(
    .N(SF_WAYS)
  ) u_sc_tag_enc (
    .req_i  (sf_lost_u_q[2*SF_WAYS-1:SF_WAYS]),
    .valid_o(sc_tag_any_u),
    .idx_o  (sc_tag_way_u)
  );

  // Isolation sweep and software clear: their reads in U are scrubs (same abandonment rules,
  // corrections written); the way they mark or clear is written through the merge above.
  ehn_sf_iso #(
    .N_CCP      (N_CCP),
    .SF_SETS    (SF_SETS),
    .SF_WAYS    (SF_WAYS),
    .ENT_W      (ENT_W),
    .SLOT_PERIOD(SF_SLOT_PERIOD)
  ) u_iso (
    .clk        (clk),
    .rst_n      (rst_n),
    .iso_i      (iso_i),
    .clr_valid_i(clr_valid_i),
    .clr_set_i  (clr_set_i),
    .clr_way_i  (clr_way_i),
    .clr_busy_o (clr_busy_o),
    .slot_i     (sc_slot),
    .take_o     (sw_take),
    .u_go_i     (sc_go_u),
    .ent_u_i    (sf_ent_u_q),
    .lost_u_i   (sf_lost_u_q),
    .vic_room2_i(vic_room2_i),
    .active_o   (sw_active),
    .rd_o       (sw_rd),
    .set_o      (sw_set),
    .mark_o     (sw_mark),
    .mark_oh_o  (sw_mark_oh),
    .drop_o     (sw_drop),
    .drop_oh_o  (sw_drop_oh),
    .wr_ent_i   (up_old_ent),
    .drop_ent_o (sw_drop_ent),
    .clr_o      (sw_clr),
    .clr_oh_o   (sw_clr_oh),
    .busy_o     (sf_iso_busy_o),
    .left_o     (sf_iso_left_o)
  );

  assign vic_claim_o = sw_mark;

  // Written rows, and the lines reported to the tracker's victim entries: an eviction, a
  // sweep's mark and a recovery that leaves the way valid.
  wire u_write = up_wr_u || sc_wr_u || sw_mark || sw_drop || sw_clr;
  wire u_report = (up_wr_u && (up_evict_i || (up_recover_i && up_st_valid))) || sw_mark;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_valid_w_q <= 1'b0;
      ev_valid_o   <= 1'b0;
    end else begin
      sf_valid_w_q <= u_write;
      ev_valid_o   <= u_report;
    end
  end

  // Reported line: the way's own tag and the set.
  always @(posedge clk) begin
    if (u_report) begin
      ev_line_o <= {up_old_tag, sf_line_u_q[SET_W-1:0]};
    end
  end

  always @(posedge clk) begin
    if (u_write) begin
      sf_set_w_q  <= sf_line_u_q[SET_W-1:0];
      sf_ent_w_q  <= up_ent_u;
      sf_plru_w_q <= sc_u_q ? sf_plru_u_q : up_plru_u;
      sf_lost_w_q <= up_lost_u;
    end
  end

  // -------------------------------------------------------------------------
  // W: encode the whole row (corrected words are rewritten clean) and write it
  // -------------------------------------------------------------------------
  ehn_sf_row_enc #(
    .WAYS    (SF_WAYS),
    .META_W  (META_W),
    .TAG_W   (TAG_W),
    .PLRU_W  (PLRU_W),
    .META_ECC(META_ECC),
    .TAGV_ECC(TAGV_ECC),
    .PLRU_ECC(PLRU_ECC),
    .ROW_W   (ROW_W)
  ) u_enc (
    .ent_i (sf_ent_w_q),
    .plru_i(sf_plru_w_q),
    .lost_i(sf_lost_w_q),
    .row_o (st_wr_row)
  );

endmodule
