// ehn_pe: protocol engine (doc/units/protocol_engine.rst). One decision per snoop-filter result.
// The key {mode, class, directory state, message, H, W, X} is built from the result and its
// sideband and matched against every row of the constant table in ehn_pe_rules.vh (generated
// from the rule table of doc/protocol.rst) in parallel by ehn_pe_match, which takes the first
// match. The holder masks that an Inv can go to and their popcounts are computed in parallel
// with the match and chosen by the row's Inv field afterwards.
// Latency: up_* and act_* are registered, one cycle after rs_valid_i; one result per cycle.
// Handshakes: none. A result is taken in the cycle it is valid; the update and the action have
// no ready. act_valid, act_err, act_uncorr, act_sf_full and up_valid are one-cycle pulses
// (zero between results); the other fields are meaningful only with act_valid or up_valid.
// Outcome order (doc/protocol.rst, Directory errors): an EVICT on a recovery way (a recall
// step: Fwd-GetM to its owner field, the next port moved in, act_again); a recoverable way of
// the set (act_uncorr: recovered on its own line when possible, the requester answered RSPK_ERR
// when its line is that way's, else looking up again); a request on a recovery way, or a miss
// in a set with a tag-lost way (RSPK_ERR); then an illegal request (act_err: RSPK_ERR, no
// update or snoop); then a miss that needs a way in a set with no empty way (act_sf_full):
// with an eligible victim and a free victim entry the victim way is marked busy (up_evict,
// act_evict), and act_wait names what the requester waits for. A busy way is matched as the
// state it was made from, except by EVICT.
// act_spec_rd follows rs_spec_rd (direct transfer routes or drops the speculative data);
// act_line always follows rs_line (snoop address, write-back, way-free event set).
module ehn_pe (
  clk,
  rst_n,
  cfg_proto_i,
  rs_valid_i,
  rs_hit_i,
  rs_way_i,
  rs_alloc_ok_i,
  rs_state_i,
  rs_owner_i,
  rs_sharers_i,
  rs_rec_i,
  rs_trk_i,
  rs_src_i,
  rs_class_i,
  rs_opcode_i,
  rs_txnid_i,
  rs_spec_rd_i,
  rs_line_i,
  up_valid_o,
  up_way_o,
  up_state_o,
  up_owner_o,
  up_sharers_o,
  act_valid_o,
  act_trk_o,
  act_src_o,
  act_txnid_o,
  act_data_src_o,
  act_spec_rd_o,
  act_line_o,
  act_mem_rd_o,
  act_mem_wr_o,
  act_wd_drop_o,
  act_rsp_o,
  act_grant_o,
  act_ack_cnt_o,
  act_expect_comp_o,
  act_fwd_o,
  act_fwd_port_o,
  act_inv_mask_o,
  act_snp_wb_o,
  act_fwd_clean_o,
  act_err_o,
  act_uncorr_o,
  act_sf_full_o,
  act_wait_o,
  act_evict_o,
  act_set_free_o,
  up_evict_o,
  rs_vic_ok_i,
  rs_busy_any_i,
  rs_rec_way_i,
  rs_rec_live_i,
  rs_rec_hit_i,
  rs_rec_tag_i,
  rs_rec_state_i,
  rs_fence_i,
  act_uncorr_way_o,
  act_dir_state_o,
  act_dir_line_o,
  act_again_o,
  act_holder_o,
  vic_room1_i,
  vic_room2_i,
  cfg_port_class_i,
  act_wr_poison_o,
  up_recover_o
);

  parameter N_CCP = 8;  // coherent ports, 1 to 16
  parameter SF_WAYS = 16;  // snoop-filter ways, power of 2, 2 to 16
  parameter TRK_DEPTH = 128;  // tracker entries, power of 2, 8 to 128
  parameter PA_W = 40;  // physical address width, 32 to 52 (width of the line field)
  parameter SF_SETS = 2048;  // snoop-filter sets, power of 2 (the set of a line)

  `include "ehn_defs.vh"
  `include "ehn_pe_rules.vh"

  localparam TRK_W = $clog2(TRK_DEPTH);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam LINE_W = PA_W - EHN_LINE_OFF_W;
  localparam SET_W = $clog2(SF_SETS);

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Configuration: HN_MODE.PROTO (registered in the register block, static while enabled)
  input wire [PROTO_W-1:0] cfg_proto_i;
  // Snoop-filter result with the request fields of its sideband
  input wire rs_valid_i;
  input wire rs_hit_i;
  input wire [WAY_W-1:0] rs_way_i;
  input wire rs_alloc_ok_i;
  input wire [DIR_ST_W-1:0] rs_state_i;
  input wire [CCP_PORT_W-1:0] rs_owner_i;
  input wire [N_CCP-1:0] rs_sharers_i;
  input wire rs_rec_i;  // the set has a recoverable way (Directory errors)
  input wire [TRK_W-1:0] rs_trk_i;
  input wire [SRC_W-1:0] rs_src_i;
  input wire [CLASS_W-1:0] rs_class_i;
  input wire [CCP_REQ_OPC_W-1:0] rs_opcode_i;
  input wire [CCP_TXN_W-1:0] rs_txnid_i;
  input wire rs_spec_rd_i;
  input wire [LINE_W-1:0] rs_line_i;  // line address, passed on to act_line_o
  // Snoop-filter update (set and tag of the result answered)
  output wire up_valid_o;
  output wire [WAY_W-1:0] up_way_o;
  output wire [DIR_ST_W-1:0] up_state_o;
  output wire [CCP_PORT_W-1:0] up_owner_o;
  output wire [N_CCP-1:0] up_sharers_o;
  // Action, to the tracker, direct transfer and snoop issue
  output wire act_valid_o;
  output wire [TRK_W-1:0] act_trk_o;
  output wire [SRC_W-1:0] act_src_o;
  output wire [CCP_TXN_W-1:0] act_txnid_o;
  output wire [DSRC_W-1:0] act_data_src_o;
  output wire act_spec_rd_o;
  output wire [LINE_W-1:0] act_line_o;
  output wire act_mem_rd_o;
  output wire act_mem_wr_o;
  output wire act_wd_drop_o;
  output wire [RSPK_W-1:0] act_rsp_o;
  output wire [CCP_GRANT_W-1:0] act_grant_o;
  output wire [CCP_ACK_W-1:0] act_ack_cnt_o;
  output wire act_expect_comp_o;
  output wire [SNPK_W-1:0] act_fwd_o;
  output wire [CCP_PORT_W-1:0] act_fwd_port_o;
  output wire [N_CCP-1:0] act_inv_mask_o;
  output wire act_snp_wb_o;
  // With a forward: its target holds the line as the MESIF forwarder (DIR_F, clean: memory's
  // copy is good)
  output wire act_fwd_clean_o;
  output wire act_err_o;
  output wire act_uncorr_o;
  output wire act_sf_full_o;
  // Full-set outcome: the wait (WAIT_*), a victim marked busy, and the way-free event
  output wire [WAIT_W-1:0] act_wait_o;
  output wire act_evict_o;
  output wire act_set_free_o;  // the update empties a valid way of act_line_o's set
  output wire up_evict_o;  // the update marks way up_way_o busy (a victim)
  // Back-invalidation inputs: victim of the result, and victim entries free in the tracker
  input wire rs_vic_ok_i;
  input wire rs_busy_any_i;
  // Directory errors: the lowest recoverable way (its index, valid bit, whether it holds the
  // lookup's line, its tag, whether its code was corrupt) and the set fence; the fault report
  // of an act_uncorr action (way, kind, the way's own line); a recall step's relook
  input wire [WAY_W-1:0] rs_rec_way_i;
  input wire rs_rec_live_i;
  input wire rs_rec_hit_i;
  input wire [LINE_W-SET_W-1:0] rs_rec_tag_i;
  input wire rs_rec_state_i;
  input wire rs_fence_i;
  output wire [WAY_W-1:0] act_uncorr_way_o;
  output wire act_dir_state_o;  // with act_uncorr: DIR_STATE (a corrupt code), else SF_UNCORR
  output wire [LINE_W-1:0] act_dir_line_o;  // with act_uncorr: the recoverable way's line
  output wire act_again_o;  // with act_valid: the victim entry looks up again when done
  output wire act_holder_o;  // with act_valid: the requester was a holder (relation H)
  input wire vic_room1_i;  // at least one victim entry neither used nor claimed
  input wire vic_room2_i;  // at least two
  // Directory-error recovery: the class of every coherent port (HN_PORTCFGn.CLASS), the
  // poisoned memory write, and the update that rewrites an uncorrectable way
  input wire [N_CCP*CLASS_W-1:0] cfg_port_class_i;
  output wire act_wr_poison_o;  // with act_mem_wr_o: the request's data is written poisoned
  output wire up_recover_o;  // the update rewrites recoverable way up_way_o under its own tag

  generate
    if (N_CCP < 1 || N_CCP > 16) begin : g_bad_n_ccp
      $error("ehn_pe: N_CCP must be 1 to 16");
    end
    if (SF_WAYS < 2 || SF_WAYS > 16 || (1 << WAY_W) != SF_WAYS) begin : g_bad_ways
      $error("ehn_pe: SF_WAYS must be a power of 2 from 2 to 16");
    end
    if (TRK_DEPTH < 8 || TRK_DEPTH > 128 || (1 << TRK_W) != TRK_DEPTH) begin : g_bad_trk
      $error("ehn_pe: TRK_DEPTH must be a power of 2 from 8 to 128");
    end
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_pe: PA_W must be 32 to 52");
    end
    if (SF_SETS < 16 || SF_SETS > 4096 || (1 << SET_W) != SF_SETS) begin : g_bad_sets
      $error("ehn_pe: SF_SETS must be a power of 2 from 16 to 4096");
    end
    if (PE_K_MODE_W != PROTO_W || PE_K_CLASS_W != CLASS_W || PE_K_STATE_W != DIR_ST_W ||
        PE_K_MSG_W != CCP_REQ_OPC_W) begin : g_bad_key
      $error("ehn_pe: ehn_pe_rules.vh does not match ehn_defs.vh; regenerate it");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Result cycle (s0): requester, entry and relations
  // -------------------------------------------------------------------------
  // A miss is DIR_I with no owner and no holders whatever the result fields carry.
  wire [  DIR_ST_W-1:0] pe_stored_s0;
  wire                  pe_evict_msg_s0;
  wire                  pe_busy_s0;
  wire [  DIR_ST_W-1:0] pe_base_s0;
  wire [  DIR_ST_W-1:0] pe_state_s0;
  wire [CCP_PORT_W-1:0] pe_owner_s0;
  wire [     N_CCP-1:0] pe_sh_s0;
  wire                  pe_req_ccp_s0;
  wire [CCP_PORT_W-1:0] pe_req_port_s0;
  wire [     N_CCP-1:0] pe_req_bit_s0;
  wire [     N_CCP-1:0] pe_own_bit_s0;
  wire                  pe_has_owner_s0;
  wire                  pe_rel_h_s0;
  wire                  pe_rel_w_s0;
  wire                  pe_rel_x_s0;
  reg  [   PROTO_W-1:0] pe_mode_s0;
  reg  [  PE_KEY_W-1:0] pe_key_s0;
  wire                  pe_mesif_s0;

  assign pe_stored_s0    = rs_hit_i ? rs_state_i : DIR_I;
  // A busy way (a back-invalidation victim) is seen by every message but EVICT as the state
  // it was made from; EVICT sees the stored state. Busy code 7 was DIR_F in MESIF (DIR_BF,
  // the forwarder kept in the owner field) and DIR_O in the other modes.
  assign pe_mesif_s0     = (cfg_proto_i == PROTO_MESIF);
  assign pe_evict_msg_s0 = (rs_opcode_i == REQ_EVICT);
  // The busy form of the stored state is not needed here (it is busy or DIR_I already).
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIR_ST_W-1:0] pe_stored_busy_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_dir_busy u_stored_busy (
    .state_i  (pe_stored_s0),
    .mesif_i  (pe_mesif_s0),
    .busy_o   (pe_stored_busy_s0),
    .base_o   (pe_base_s0),
    .is_busy_o(pe_busy_s0)
  );
  assign pe_state_s0 = pe_evict_msg_s0 ? pe_stored_s0 : pe_base_s0;
  assign pe_owner_s0 = rs_hit_i ? rs_owner_i : {CCP_PORT_W{1'b0}};
  assign pe_sh_s0    = rs_hit_i ? rs_sharers_i : {N_CCP{1'b0}};
  // A requester with SRC_IO_B set is an I/O port: never a holder, never the owner. For the
  // error completion's repair (RmvI, RmvS) the relations are those of the coherent port that
  // the lookup's txnid field names (the tracker writes it; no one is answered).
  wire pe_rmv_s0;

  assign pe_rmv_s0      = (rs_opcode_i == REQ_RMV_I) | (rs_opcode_i == REQ_RMV_S);
  assign pe_req_ccp_s0  = pe_rmv_s0 | ~rs_src_i[SRC_IO_B];
  assign pe_req_port_s0 = pe_rmv_s0 ? rs_txnid_i[CCP_PORT_W-1:0] : rs_src_i[CCP_PORT_W-1:0];

  genvar port;
  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_port
      localparam [CCP_PORT_W-1:0] PORT_IDX = port;
      assign pe_req_bit_s0[port] = pe_req_ccp_s0 & (pe_req_port_s0 == PORT_IDX);
      assign pe_own_bit_s0[port] = (pe_owner_s0 == PORT_IDX);
    end
  endgenerate

  assign pe_has_owner_s0 = (pe_state_s0 == DIR_EM) | (pe_state_s0 == DIR_O) |
                           (pe_state_s0 == DIR_F);
  assign pe_rel_h_s0 = |(pe_sh_s0 & pe_req_bit_s0);
  assign pe_rel_w_s0 = pe_has_owner_s0 & pe_req_ccp_s0 & (pe_owner_s0 == pe_req_port_s0);
  assign pe_rel_x_s0 = |(pe_sh_s0 & ~pe_req_bit_s0);

  // HN_MODE.PROTO 3 is reserved and behaves as MESI.
  always @* begin
    pe_mode_s0 = PROTO_MESI;
    if (cfg_proto_i == PROTO_MOESI || cfg_proto_i == PROTO_MESIF) begin
      pe_mode_s0 = cfg_proto_i;
    end
  end

  always @* begin
    pe_key_s0                               = {PE_KEY_W{1'b0}};
    pe_key_s0[PE_K_MODE_LSB+:PE_K_MODE_W]   = pe_mode_s0;
    pe_key_s0[PE_K_CLASS_LSB+:PE_K_CLASS_W] = rs_class_i;
    pe_key_s0[PE_K_STATE_LSB+:PE_K_STATE_W] = pe_state_s0;
    pe_key_s0[PE_K_MSG_LSB+:PE_K_MSG_W]     = rs_opcode_i;
    pe_key_s0[PE_K_H_LSB]                   = pe_rel_h_s0;
    pe_key_s0[PE_K_W_LSB]                   = pe_rel_w_s0;
    pe_key_s0[PE_K_X_LSB]                   = pe_rel_x_s0;
  end

  // -------------------------------------------------------------------------
  // Rule match: every row in parallel, first match by a priority select (ehn_pe_match)
  // -------------------------------------------------------------------------
  wire [PE_ACT_W-1:0] pe_act_s0;
  wire                pe_any_s0;

  ehn_pe_match u_match (
    .key_i(pe_key_s0),
    .act_o(pe_act_s0),
    .any_o(pe_any_s0)
  );

  // Fields of the selected row (all zero when no row matches).
  wire                   pe_a_err_s0 = pe_act_s0[PE_A_ERR_LSB];
  wire                   pe_a_ns_keep_s0 = pe_act_s0[PE_A_NS_KEEP_LSB];
  wire [   DIR_ST_W-1:0] pe_a_ns_s0 = pe_act_s0[PE_A_NS_LSB+:PE_A_NS_W];
  wire [            1:0] pe_a_own_s0 = pe_act_s0[PE_A_OWN_LSB+:PE_A_OWN_W];
  wire [            2:0] pe_a_sh_s0 = pe_act_s0[PE_A_SH_LSB+:PE_A_SH_W];
  wire                   pe_a_upd_s0 = pe_act_s0[PE_A_UPD_LSB];
  wire                   pe_a_alloc_s0 = pe_act_s0[PE_A_ALLOC_LSB];
  wire [     DSRC_W-1:0] pe_a_dsrc_s0 = pe_act_s0[PE_A_DSRC_LSB+:PE_A_DSRC_W];
  wire [     SNPK_W-1:0] pe_a_fwd_s0 = pe_act_s0[PE_A_FWD_LSB+:PE_A_FWD_W];
  wire [            1:0] pe_a_inv_s0 = pe_act_s0[PE_A_INV_LSB+:PE_A_INV_W];
  wire [     RSPK_W-1:0] pe_a_rsp_s0 = pe_act_s0[PE_A_RSP_LSB+:PE_A_RSP_W];
  wire [CCP_GRANT_W-1:0] pe_a_grant_s0 = pe_act_s0[PE_A_GRANT_LSB+:PE_A_GRANT_W];
  wire                   pe_a_ack_s0 = pe_act_s0[PE_A_ACK_LSB];
  wire                   pe_a_wr_s0 = pe_act_s0[PE_A_WR_LSB];
  wire                   pe_a_drop_s0 = pe_act_s0[PE_A_DROP_LSB];
  wire                   pe_a_wb_s0 = pe_act_s0[PE_A_WB_LSB];
  wire                   pe_a_cmp_s0 = pe_act_s0[PE_A_CMP_LSB];

  // -------------------------------------------------------------------------
  // Holder masks and counts, in parallel with the match
  // -------------------------------------------------------------------------
  wire [      N_CCP-1:0] pe_oth_s0;  // holders other than the requester
  wire [      N_CCP-1:0] pe_othf_s0;  // ... and other than the owner (forward rows)
  wire [  CCP_ACK_W-1:0] pe_oth_cnt_s0;
  wire [  CCP_ACK_W-1:0] pe_othf_cnt_s0;
  wire [  CCP_ACK_W-1:0] pe_all_cnt_s0;
  wire [      N_CCP-1:0] pe_allf_s0;  // every holder but the owner (forward rows)
  wire [  CCP_ACK_W-1:0] pe_allf_cnt_s0;

  assign pe_oth_s0  = pe_sh_s0 & ~pe_req_bit_s0;
  assign pe_othf_s0 = pe_oth_s0 & ~pe_own_bit_s0;
  assign pe_allf_s0 = pe_sh_s0 & ~pe_own_bit_s0;

  ehn_pe_popcnt #(
    .N    (N_CCP),
    .OUT_W(CCP_ACK_W)
  ) u_cnt_oth (
    .vec_i(pe_oth_s0),
    .cnt_o(pe_oth_cnt_s0)
  );

  ehn_pe_popcnt #(
    .N    (N_CCP),
    .OUT_W(CCP_ACK_W)
  ) u_cnt_othf (
    .vec_i(pe_othf_s0),
    .cnt_o(pe_othf_cnt_s0)
  );

  ehn_pe_popcnt #(
    .N    (N_CCP),
    .OUT_W(CCP_ACK_W)
  ) u_cnt_all (
    .vec_i(pe_sh_s0),
    .cnt_o(pe_all_cnt_s0)
  );

  ehn_pe_popcnt #(
    .N    (N_CCP),
    .OUT_W(CCP_ACK_W)
  ) u_cnt_allf (
    .vec_i(pe_allf_s0),
    .cnt_o(pe_allf_cnt_s0)
  );

  // -------------------------------------------------------------------------
  // Directory errors (doc/protocol.rst, Directory errors)
  // -------------------------------------------------------------------------
  // An EVICT that hits applies its row (or, on a recovery way, its recall step) whatever
  // else the set holds. A recovery way is DIR_BE whose owner is not among its sharers (an
  // eviction victim's DIR_BE has its owner as the only sharer).
  wire pe_evhit_s0;
  wire pe_rway_s0;
  wire pe_step_s0;

  assign pe_evhit_s0 = pe_evict_msg_s0 & rs_hit_i;
  assign pe_rway_s0  = rs_hit_i & (rs_state_i == DIR_BE) & ~|(pe_own_bit_s0 & rs_sharers_i);
  assign pe_step_s0  = pe_evhit_s0 & pe_rway_s0;

  // The recovery of a set by one of the two previous actions is not in this result's row
  // (lookups one and two ahead), so a recoverable way seen then may be the one already
  // rewritten: such a lookup looks up again (act_sf_full with WAIT_NOW) instead of acting
  // on it twice.
  reg              pe_rec1_q;  // the action now in the output registers recovered a way
  reg              pe_rec2_q;  // the action before it
  reg  [SET_W-1:0] pe_set1_q;  // set of the result one cycle ago
  reg  [SET_W-1:0] pe_set2_q;  // set of the result two cycles ago
  wire [SET_W-1:0] pe_set_s0;
  wire             pe_rec_s0;
  wire             pe_rec_seen_s0;
  wire             pe_rec_old_s0;
  wire             pe_rec_new_s0;

  assign pe_set_s0 = rs_line_i[SET_W-1:0];
  assign pe_rec_s0 = rs_rec_i & ~pe_evhit_s0;
  assign pe_rec_seen_s0 = (pe_rec1_q & (pe_set1_q == pe_set_s0)) |
                          (pe_rec2_q & (pe_set2_q == pe_set_s0));
  assign pe_rec_old_s0 = pe_rec_s0 & pe_rec_seen_s0;
  assign pe_rec_new_s0 = pe_rec_s0 & ~pe_rec_seen_s0;

  // -------------------------------------------------------------------------
  // Outcome
  // -------------------------------------------------------------------------
  // Illegal rows and a key that matches no row carry an all-zero action apart from ERR, so
  // only the directory-error and full-set outcomes need to gate the action fields.
  wire pe_illegal_s0;
  wire pe_alloc_s0;
  wire pe_no_way_s0;
  wire pe_err_s0;
  wire pe_full_s0;
  wire pe_send_s0;
  wire pe_upd_s0;
  wire pe_tbl_s0;  // the rule table decides (no directory-error outcome, no recall step)

  assign pe_illegal_s0 = pe_a_err_s0 | ~pe_any_s0;
  assign pe_alloc_s0   = ~rs_hit_i & pe_a_alloc_s0;
  assign pe_no_way_s0  = pe_alloc_s0 & ~rs_alloc_ok_i;
  assign pe_err_s0     = pe_tbl_s0 & pe_illegal_s0;
  assign pe_full_s0    = pe_tbl_s0 & ~pe_illegal_s0 & pe_no_way_s0;
  assign pe_send_s0    = pe_tbl_s0 & ~pe_no_way_s0;
  assign pe_upd_s0     = pe_send_s0 & ~pe_illegal_s0 & (rs_hit_i ? pe_a_upd_s0 : pe_a_alloc_s0);

  // -------------------------------------------------------------------------
  // Full set: eviction or wait (doc/protocol.rst, Back-invalidation)
  // -------------------------------------------------------------------------
  // The two previous actions' way-free events are not in this result's row (lookups one and
  // two ahead): a full set that one of them just emptied looks up again instead of evicting.
  reg               pe_free1_q;  // the action now in the output registers emptied a way
  reg               pe_free2_q;  // the action before it
  reg               pe_act_evict_q;
  wire              pe_freed_s0;
  wire              pe_room_s0;
  wire              pe_evict_s0;
  reg  [WAIT_W-1:0] pe_wait_s0;
  wire              pe_set_free_s0;

  assign pe_freed_s0 = (pe_free1_q & (pe_set1_q == pe_set_s0)) |
                       (pe_free2_q & (pe_set2_q == pe_set_s0));
  // A victim entry is claimed by the action that evicts or recovers a way; the tracker's room
  // does not yet count the previous action's claim.
  assign pe_room_s0 = pe_act_evict_q ? vic_room2_i : vic_room1_i;
  // One way of a set is emptied at a time: with a busy way in the set the lookup waits for
  // its way-free event (WAIT_SET) and does not evict another line.
  assign pe_evict_s0 = pe_full_s0 & ~pe_freed_s0 & rs_vic_ok_i & pe_room_s0 & ~rs_busy_any_i;

  // Recovery of the lowest recoverable way (rs_rec_way_i) on its own line: written empty when
  // its valid bit is clear or no port is MESI-class; else, with victim room, as a recovery way
  // (DIR_BE, owner the lowest MESI-class port, sharers the other MESI-class ports), its line
  // reported to the victim entries (act_evict). The requester: answered RSPK_ERR when its line
  // is that way's (an EVICT: nothing), else it looks up again when the recovery took the
  // update, else it goes on to the table (the way is not good: never hit, empty or victim).
  wire [     N_CCP-1:0] pe_mesi_ports_s0;
  wire                  pe_rec_vic_need_s0;
  wire                  pe_rec_do_s0;
  wire                  pe_rec_vic_s0;
  wire                  pe_rec_clr_s0;
  wire                  pe_rec_err_s0;
  wire                  pe_rec_relook_s0;
  wire                  pe_rway_err_s0;
  wire                  pe_fence_err_s0;
  wire                  pe_dir_s0;  // the directory-error outcome decides
  wire                  pe_derr_s0;  // ... and answers the requester RSPK_ERR
  wire                  pe_derr_drop_s0;  // ... releasing its data unwritten
  wire [     N_CCP-1:0] pe_mesi_first_s0;
  wire [CCP_PORT_W-1:0] pe_mesi_first_idx_s0;
  wire [     N_CCP-1:0] pe_step_first_s0;
  wire [CCP_PORT_W-1:0] pe_step_first_idx_s0;
  wire                  pe_step_more_s0;

  generate
    for (port = 0; port < N_CCP; port = port + 1) begin : g_mesi
      assign pe_mesi_ports_s0[port] = (cfg_port_class_i[port*CLASS_W+:CLASS_W] == CLASS_MESI);
    end
  endgenerate

  ehn_pe_first_port #(
    .N_CCP(N_CCP)
  ) u_mesi_first (
    .vec_i  (pe_mesi_ports_s0),
    .first_o(pe_mesi_first_s0),
    .idx_o  (pe_mesi_first_idx_s0)
  );

  ehn_pe_first_port #(
    .N_CCP(N_CCP)
  ) u_step_first (
    .vec_i  (rs_sharers_i),
    .first_o(pe_step_first_s0),
    .idx_o  (pe_step_first_idx_s0)
  );

  assign pe_rec_vic_need_s0 = rs_rec_live_i & (|pe_mesi_ports_s0);
  assign pe_rec_do_s0       = pe_rec_new_s0 & (~pe_rec_vic_need_s0 | pe_room_s0);
  assign pe_rec_vic_s0      = pe_rec_do_s0 & pe_rec_vic_need_s0;
  assign pe_rec_clr_s0      = pe_rec_do_s0 & ~pe_rec_vic_need_s0;
  assign pe_rec_err_s0      = pe_rec_new_s0 & rs_rec_hit_i;
  assign pe_rec_relook_s0   = pe_rec_do_s0 & ~rs_rec_hit_i;
  assign pe_dir_s0          = pe_rec_old_s0 | pe_rec_err_s0 | pe_rec_relook_s0;
  // A request on a recovery way, and a miss in a set with a tag-lost way, are answered
  // RSPK_ERR; an EVICT goes to its row (EV4 on a miss).
  assign pe_rway_err_s0     = ~pe_dir_s0 & pe_rway_s0 & ~pe_evict_msg_s0;
  assign pe_fence_err_s0    = ~pe_dir_s0 & ~pe_rway_s0 & rs_fence_i & ~rs_hit_i & ~pe_evict_msg_s0;
  assign pe_tbl_s0          = ~pe_dir_s0 & ~pe_rway_err_s0 & ~pe_fence_err_s0 & ~pe_step_s0;
  assign pe_derr_s0         = (pe_rec_err_s0 | pe_rway_err_s0 | pe_fence_err_s0) & ~pe_evict_msg_s0;
  assign pe_derr_drop_s0    = (pe_rec_err_s0 | pe_rway_err_s0) & ~pe_evict_msg_s0;
  // Recall step: sharers left after the owner field's port.
  assign pe_step_more_s0    = |rs_sharers_i;

  always @* begin
    pe_wait_s0 = WAIT_NOW;
    if (!pe_freed_s0 && !pe_rec_old_s0 && !pe_rec_relook_s0) begin
      if (pe_evict_s0 || rs_busy_any_i) begin
        pe_wait_s0 = WAIT_SET;
      end else if (rs_vic_ok_i) begin
        pe_wait_s0 = WAIT_VIC;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Next directory entry
  // -------------------------------------------------------------------------
  reg [  DIR_ST_W-1:0] pe_nstate_s0;
  reg [CCP_PORT_W-1:0] pe_nowner_s0;
  reg [     N_CCP-1:0] pe_nsh_s0;

  reg [  DIR_ST_W-1:0] pe_rstate_s0;
  // Next state of the row; a request on a busy way leaves it busy (its busy form) unless the
  // row empties it, so the way stays a victim until its EVICT.
  always @* begin
    pe_rstate_s0 = pe_state_s0;
    if (!pe_a_ns_keep_s0) begin
      pe_rstate_s0 = pe_a_ns_s0;
    end
  end
  // Only the busy form of the row's next state is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIR_ST_W-1:0] pe_rstate_base_s0;
  wire                pe_rstate_busy_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DIR_ST_W-1:0] pe_rstate_bform_s0;

  ehn_dir_busy u_next_busy (
    .state_i  (pe_rstate_s0),
    .mesif_i  (pe_mesif_s0),
    .busy_o   (pe_rstate_bform_s0),
    .base_o   (pe_rstate_base_s0),
    .is_busy_o(pe_rstate_busy_s0)
  );

  always @* begin
    pe_nstate_s0 = pe_rstate_s0;
    if (pe_busy_s0 && !pe_evict_msg_s0) begin
      pe_nstate_s0 = pe_rstate_bform_s0;
    end
  end

  always @* begin
    pe_nowner_s0 = pe_owner_s0;
    case (pe_a_own_s0)
      PE_OWN_REQ:  pe_nowner_s0 = pe_req_port_s0;
      PE_OWN_NONE: pe_nowner_s0 = {CCP_PORT_W{1'b0}};
      default:     pe_nowner_s0 = pe_owner_s0;
    endcase
  end

  always @* begin
    pe_nsh_s0 = pe_sh_s0;
    case (pe_a_sh_s0)
      PE_SH_ADD:  pe_nsh_s0 = pe_sh_s0 | pe_req_bit_s0;
      PE_SH_DEL:  pe_nsh_s0 = pe_sh_s0 & ~pe_req_bit_s0;
      PE_SH_ONLY: pe_nsh_s0 = pe_req_bit_s0;
      PE_SH_CLR:  pe_nsh_s0 = {N_CCP{1'b0}};
      default:    pe_nsh_s0 = pe_sh_s0;
    endcase
  end

  // The update: the row's way and entry, or the recovered way.
  reg [     WAY_W-1:0] pe_uway_s0;
  reg [  DIR_ST_W-1:0] pe_ustate_s0;
  reg [CCP_PORT_W-1:0] pe_uowner_s0;
  reg [     N_CCP-1:0] pe_ush_s0;

  always @* begin
    pe_uway_s0   = rs_way_i;
    pe_ustate_s0 = pe_nstate_s0;
    pe_uowner_s0 = pe_nowner_s0;
    pe_ush_s0    = pe_nsh_s0;
    if (pe_step_s0) begin
      pe_ustate_s0 = pe_step_more_s0 ? DIR_BE : DIR_I;
      pe_uowner_s0 = pe_step_first_idx_s0;
      pe_ush_s0    = rs_sharers_i & ~pe_step_first_s0;
    end
    if (pe_rec_do_s0) begin
      pe_uway_s0   = rs_rec_way_i;
      pe_ustate_s0 = pe_rec_vic_s0 ? DIR_BE : DIR_I;
      pe_uowner_s0 = pe_rec_vic_s0 ? pe_mesi_first_idx_s0 : {CCP_PORT_W{1'b0}};
      pe_ush_s0    = pe_mesi_ports_s0 & ~pe_mesi_first_s0 & {N_CCP{pe_rec_vic_s0}};
    end
  end

  // A way-free event: the update empties a way that was valid (a hit written DIR_I, the last
  // recall step), or a recoverable way is written empty.
  assign pe_set_free_s0 = (pe_upd_s0 & rs_hit_i & (pe_nstate_s0 == DIR_I)) | pe_rec_clr_s0 |
                          (pe_step_s0 & ~pe_step_more_s0);

  // -------------------------------------------------------------------------
  // Action fields
  // -------------------------------------------------------------------------
  reg [      N_CCP-1:0] pe_inv_sel_s0;
  reg [  CCP_ACK_W-1:0] pe_inv_cnt_s0;
  reg [      N_CCP-1:0] pe_inv_mask_s0;
  reg [  CCP_ACK_W-1:0] pe_ack_cnt_s0;
  reg [     DSRC_W-1:0] pe_dsrc_s0;
  reg [     RSPK_W-1:0] pe_rsp_s0;
  reg [CCP_GRANT_W-1:0] pe_grant_s0;
  reg [     SNPK_W-1:0] pe_fwd_s0;
  reg [ CCP_PORT_W-1:0] pe_fwd_port_s0;
  reg                   pe_mem_rd_s0;
  reg                   pe_mem_wr_s0;
  reg                   pe_wd_drop_s0;
  reg                   pe_snp_wb_s0;
  reg                   pe_cmp_s0;

  // Inv targets: the row picks one of the masks computed in parallel with the match.
  always @* begin
    pe_inv_sel_s0 = {N_CCP{1'b0}};
    pe_inv_cnt_s0 = {CCP_ACK_W{1'b0}};
    case (pe_a_inv_s0)
      PE_INV_OTHERS: begin
        pe_inv_sel_s0 = pe_oth_s0;
        pe_inv_cnt_s0 = pe_oth_cnt_s0;
      end
      PE_INV_OTHERS_FWD: begin
        pe_inv_sel_s0 = pe_othf_s0;
        pe_inv_cnt_s0 = pe_othf_cnt_s0;
      end
      // "Inv others and r": every holder, the requester included; a row that also forwards
      // (AT3) sends the owner only its Fwd-GetM, never an Inv beside it.
      PE_INV_ALL: begin
        if (pe_a_fwd_s0 != SNPK_NONE) begin
          pe_inv_sel_s0 = pe_allf_s0;
          pe_inv_cnt_s0 = pe_allf_cnt_s0;
        end else begin
          pe_inv_sel_s0 = pe_sh_s0;
          pe_inv_cnt_s0 = pe_all_cnt_s0;
        end
      end
      default: begin
        pe_inv_sel_s0 = {N_CCP{1'b0}};
        pe_inv_cnt_s0 = {CCP_ACK_W{1'b0}};
      end
    endcase
  end

  always @* begin
    pe_inv_mask_s0 = {N_CCP{1'b0}};
    pe_ack_cnt_s0  = {CCP_ACK_W{1'b0}};
    if (pe_send_s0) begin
      pe_inv_mask_s0 = pe_inv_sel_s0;
      // DATA and GRANT carry the count; COMP and ATOMIC rows have ACK clear (the home collects).
      if (pe_a_ack_s0) begin
        pe_ack_cnt_s0 = pe_inv_cnt_s0;
      end
    end
  end

  always @* begin
    pe_dsrc_s0   = DSRC_NONE;
    pe_rsp_s0    = RSPK_NONE;
    pe_grant_s0  = {CCP_GRANT_W{1'b0}};
    pe_mem_rd_s0 = 1'b0;
    pe_cmp_s0    = 1'b0;
    if (pe_send_s0) begin
      pe_dsrc_s0   = pe_a_dsrc_s0;
      pe_rsp_s0    = pe_a_rsp_s0;
      pe_grant_s0  = pe_a_grant_s0;
      pe_mem_rd_s0 = (pe_a_dsrc_s0 == DSRC_MEM) & ~rs_spec_rd_i;
      pe_cmp_s0    = pe_a_cmp_s0;
    end
    // An illegal request and one whose lookup is uncorrectable are answered with the error
    // response, I/O requesters included; a victim entry (EVICT) is never answered.
    if ((pe_err_s0 & ~pe_evict_msg_s0) | pe_derr_s0) begin
      pe_rsp_s0 = RSPK_ERR;
    end
  end

  always @* begin
    pe_fwd_s0      = SNPK_NONE;
    pe_fwd_port_s0 = {CCP_PORT_W{1'b0}};
    pe_snp_wb_s0   = 1'b0;
    if (pe_send_s0) begin
      pe_fwd_s0    = pe_a_fwd_s0;
      pe_snp_wb_s0 = pe_a_wb_s0;
      if (pe_a_fwd_s0 != SNPK_NONE) begin
        pe_fwd_port_s0 = pe_owner_s0;
      end
    end
    // Recall step: Fwd-GetM to the owner field's port, a dirty answer written to memory.
    if (pe_step_s0) begin
      pe_fwd_s0      = SNPK_FWD_GETM;
      pe_fwd_port_s0 = pe_owner_s0;
      pe_snp_wb_s0   = 1'b1;
    end
  end

  // A request that carries data and is not served (illegal, or answered by a directory error)
  // still releases its write-data slot, or the port would lose the slot for good. The line
  // data of a PutM, PutO or PutV that misses in a fenced set is written to memory poisoned
  // instead (no recall will come, and the directory cannot say whether memory or a client
  // holds the newer copy); on a recoverable or recovery way it is released (the sender keeps
  // the line and the recall takes it); an ATOMIC's operand is released. A lookup that looks
  // up again keeps its data.
  wire pe_has_line_s0;
  wire pe_has_data_s0;
  reg  pe_wr_poison_s0;

  assign pe_has_line_s0 = (rs_opcode_i == REQ_PUTM) | (rs_opcode_i == REQ_PUTO) |
                          (rs_opcode_i == REQ_PUTV);
  assign pe_has_data_s0 = pe_has_line_s0 | (rs_opcode_i == REQ_ATOMIC);

  always @* begin
    pe_mem_wr_s0    = 1'b0;
    pe_wd_drop_s0   = 1'b0;
    pe_wr_poison_s0 = 1'b0;
    if (pe_send_s0) begin
      pe_mem_wr_s0  = pe_a_wr_s0;
      pe_wd_drop_s0 = pe_a_drop_s0;
    end
    if (pe_fence_err_s0 & pe_has_line_s0) begin
      pe_mem_wr_s0    = 1'b1;
      pe_wr_poison_s0 = 1'b1;
    end
    if (((pe_fence_err_s0 & ~pe_has_line_s0) | pe_derr_drop_s0 | pe_err_s0) & pe_has_data_s0) begin
      pe_wd_drop_s0 = 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  // Pulses: reset, zero in cycles without a result.
  reg pe_up_valid_q;
  reg pe_act_valid_q;
  reg pe_act_err_q;
  reg pe_act_uncorr_q;
  reg pe_act_sf_full_q;
  reg pe_act_set_free_q;
  reg pe_up_evict_q;
  reg pe_up_recover_q;
  reg pe_act_again_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_up_valid_q     <= 1'b0;
      pe_act_valid_q    <= 1'b0;
      pe_act_err_q      <= 1'b0;
      pe_act_uncorr_q   <= 1'b0;
      pe_act_sf_full_q  <= 1'b0;
      pe_act_evict_q    <= 1'b0;
      pe_act_set_free_q <= 1'b0;
      pe_up_evict_q     <= 1'b0;
      pe_up_recover_q   <= 1'b0;
      pe_act_again_q    <= 1'b0;
      pe_free1_q        <= 1'b0;
      pe_free2_q        <= 1'b0;
      pe_rec1_q         <= 1'b0;
      pe_rec2_q         <= 1'b0;
    end else begin
      pe_up_valid_q     <= rs_valid_i & (pe_upd_s0 | pe_evict_s0 | pe_rec_do_s0 | pe_step_s0);
      pe_up_evict_q     <= rs_valid_i & pe_evict_s0;
      pe_up_recover_q   <= rs_valid_i & pe_rec_do_s0;
      pe_act_again_q    <= rs_valid_i & pe_step_s0 & pe_step_more_s0;
      pe_act_evict_q    <= rs_valid_i & (pe_evict_s0 | pe_rec_vic_s0);
      pe_act_set_free_q <= rs_valid_i & pe_set_free_s0;
      pe_free1_q        <= rs_valid_i & pe_set_free_s0;
      pe_free2_q        <= pe_free1_q;
      pe_rec1_q         <= rs_valid_i & pe_rec_do_s0;
      pe_rec2_q         <= pe_rec1_q;
      pe_act_valid_q    <= rs_valid_i;
      pe_act_err_q      <= rs_valid_i & pe_err_s0;
      pe_act_uncorr_q   <= rs_valid_i & pe_rec_new_s0;
      pe_act_sf_full_q  <= rs_valid_i & (pe_full_s0 | pe_rec_old_s0 | pe_rec_relook_s0);
    end
  end

  // Payload: loaded with each result, no reset.
  reg [      WAY_W-1:0] pe_up_way_q;
  reg [   DIR_ST_W-1:0] pe_up_state_q;
  reg [ CCP_PORT_W-1:0] pe_up_owner_q;
  reg [      N_CCP-1:0] pe_up_sharers_q;
  reg [      TRK_W-1:0] pe_act_trk_q;
  reg [      SRC_W-1:0] pe_act_src_q;
  reg [  CCP_TXN_W-1:0] pe_act_txnid_q;
  reg [     DSRC_W-1:0] pe_act_data_src_q;
  reg                   pe_act_spec_rd_q;
  reg [     LINE_W-1:0] pe_act_line_q;
  reg                   pe_act_mem_rd_q;
  reg                   pe_act_mem_wr_q;
  reg                   pe_act_wd_drop_q;
  reg [     RSPK_W-1:0] pe_act_rsp_q;
  reg [CCP_GRANT_W-1:0] pe_act_grant_q;
  reg [  CCP_ACK_W-1:0] pe_act_ack_cnt_q;
  reg                   pe_act_expect_comp_q;
  reg [     SNPK_W-1:0] pe_act_fwd_q;
  reg [ CCP_PORT_W-1:0] pe_act_fwd_port_q;
  reg [      N_CCP-1:0] pe_act_inv_mask_q;
  reg                   pe_act_snp_wb_q;
  reg                   pe_act_fwd_clean_q;
  reg [     WAIT_W-1:0] pe_act_wait_q;
  reg [      WAY_W-1:0] pe_act_uncorr_way_q;
  reg                   pe_act_wr_poison_q;
  reg                   pe_act_dir_state_q;
  reg [     LINE_W-1:0] pe_act_dir_line_q;
  reg                   pe_act_holder_q;

  // Sets of the two previous results (read only with pe_free*_q / pe_rec*_q).
  always @(posedge clk) begin
    pe_set1_q <= pe_set_s0;
    pe_set2_q <= pe_set1_q;
  end
  always @(posedge clk) begin
    if (rs_valid_i) begin
      pe_up_way_q          <= pe_uway_s0;
      pe_up_state_q        <= pe_ustate_s0;
      pe_up_owner_q        <= pe_uowner_s0;
      pe_up_sharers_q      <= pe_ush_s0;
      pe_act_trk_q         <= rs_trk_i;
      pe_act_src_q         <= rs_src_i;
      pe_act_txnid_q       <= rs_txnid_i;
      pe_act_data_src_q    <= pe_dsrc_s0;
      pe_act_spec_rd_q     <= rs_spec_rd_i;
      pe_act_wait_q        <= pe_wait_s0;
      pe_act_uncorr_way_q  <= rs_rec_way_i;
      pe_act_dir_state_q   <= rs_rec_state_i;
      pe_act_dir_line_q    <= {rs_rec_tag_i, pe_set_s0};
      pe_act_line_q        <= rs_line_i;
      pe_act_mem_rd_q      <= pe_mem_rd_s0;
      pe_act_mem_wr_q      <= pe_mem_wr_s0;
      pe_act_wr_poison_q   <= pe_wr_poison_s0;
      pe_act_wd_drop_q     <= pe_wd_drop_s0;
      pe_act_rsp_q         <= pe_rsp_s0;
      pe_act_grant_q       <= pe_grant_s0;
      pe_act_ack_cnt_q     <= pe_ack_cnt_s0;
      pe_act_expect_comp_q <= pe_cmp_s0;
      pe_act_fwd_q         <= pe_fwd_s0;
      pe_act_fwd_port_q    <= pe_fwd_port_s0;
      pe_act_inv_mask_q    <= pe_inv_mask_s0;
      pe_act_snp_wb_q      <= pe_snp_wb_s0;
      pe_act_holder_q      <= pe_rel_h_s0;
      pe_act_fwd_clean_q   <= (pe_state_s0 == DIR_F);
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign up_valid_o        = pe_up_valid_q;
  assign up_way_o          = pe_up_way_q;
  assign up_state_o        = pe_up_state_q;
  assign up_owner_o        = pe_up_owner_q;
  assign up_sharers_o      = pe_up_sharers_q;
  assign act_valid_o       = pe_act_valid_q;
  assign act_trk_o         = pe_act_trk_q;
  assign act_src_o         = pe_act_src_q;
  assign act_txnid_o       = pe_act_txnid_q;
  assign act_data_src_o    = pe_act_data_src_q;
  assign act_spec_rd_o     = pe_act_spec_rd_q;
  assign act_line_o        = pe_act_line_q;
  assign act_mem_rd_o      = pe_act_mem_rd_q;
  assign act_mem_wr_o      = pe_act_mem_wr_q;
  assign act_wd_drop_o     = pe_act_wd_drop_q;
  assign act_rsp_o         = pe_act_rsp_q;
  assign act_grant_o       = pe_act_grant_q;
  assign act_ack_cnt_o     = pe_act_ack_cnt_q;
  assign act_expect_comp_o = pe_act_expect_comp_q;
  assign act_fwd_o         = pe_act_fwd_q;
  assign act_fwd_port_o    = pe_act_fwd_port_q;
  assign act_inv_mask_o    = pe_act_inv_mask_q;
  assign act_snp_wb_o      = pe_act_snp_wb_q;
  assign act_fwd_clean_o   = pe_act_fwd_clean_q;
  assign act_err_o         = pe_act_err_q;
  assign act_uncorr_o      = pe_act_uncorr_q;
  assign act_sf_full_o     = pe_act_sf_full_q;
  assign act_wait_o        = pe_act_wait_q;
  assign act_uncorr_way_o  = pe_act_uncorr_way_q;
  assign act_evict_o       = pe_act_evict_q;
  assign act_set_free_o    = pe_act_set_free_q;
  assign up_evict_o        = pe_up_evict_q;
  assign up_recover_o      = pe_up_recover_q;
  assign act_wr_poison_o   = pe_act_wr_poison_q;
  assign act_dir_state_o   = pe_act_dir_state_q;
  assign act_dir_line_o    = pe_act_dir_line_q;
  assign act_again_o       = pe_act_again_q;
  assign act_holder_o      = pe_act_holder_q;

endmodule
