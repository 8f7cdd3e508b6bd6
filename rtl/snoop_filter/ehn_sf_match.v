// ehn_sf_match: snoop-filter lookup stage L2 logic: way classes, tag compare, hit select,
// allocation and back-invalidation victim choice, directory-error fields.
// A way is good when neither of its words was lost, its valid bit agrees with its state
// (valid exactly when not DIR_I) and its state code exists in mode_i (DIR_O only in MOESI,
// DIR_F only in MESIF, code 7 not in MESI); recoverable when its tag word is intact and it is
// not good; tag-lost when its tag word was lost. Only good ways hit (valid, tag equal to
// tag_i; a busy way hits too), are empty for allocation or are victims. On a hit the way's
// state, owner and sharers are returned; on a miss the state is DIR_I and way_o is the
// lowest empty way not in excl_i (alloc_ok_o), else the victim with vic_ok_o when one is
// eligible, else the PLRU leaf. Eligible: valid, not busy, not in excl_i (ways that the two
// same-set lookups ahead, whose updates are not in this row, hit or allocate) and a tag other
// than that of each same-set lookup one or two behind (bh1, bh0). The victim is the PLRU leaf
// when eligible, else the lowest eligible way. rec_*: the lowest recoverable way, its valid
// bit, its tag, whether it holds tag_i's line, and whether it decoded (a corrupt code);
// fence_o / fence_way_o: a tag-lost way and the lowest one; busy_any_o: a good busy way.
// Depth: tag XOR, a TAG_W-input AND and a WAYS-input AND-OR for the hit fields (about 12
// levels for 16 ways and 23 tag bits); the class flags (3-bit compares) and the lowest
// recoverable way's one-hot select run beside it. Latency: combinational. Handshakes: none.

module ehn_sf_match #(
  parameter N_CCP = 8,   // coherent ports: sharer-vector width
  parameter WAYS  = 16,  // ways per set
  parameter TAG_W = 23,  // tag bits of an entry
  parameter ENT_W = 39,  // entry bits {valid, tag, state, owner, sharers} (checked)
  parameter WAY_W = 4    // way index bits, clog2(WAYS) (checked)
) (
  // Decoded set row, its lost words, the directory mode and the lookup's tag
  input  wire [WAYS*ENT_W-1:0] ent_i,        // way w at [w*ENT_W +: ENT_W]
  input  wire [    2*WAYS-1:0] lost_i,       // bit w: state word lost, WAYS+w: tag word
  input  wire [           1:0] mode_i,       // HN_MODE.PROTO (3 is matched as MESI)
  input  wire [      WAYS-1:0] excl_i,       // ways not to offer for allocation or as victim
  input  wire [      WAYS-2:0] plru_i,       // tree PLRU node bits
  input  wire [     TAG_W-1:0] tag_i,        // tag of the looked-up line
  // Same-set lookups one (bh1) and two (bh0) behind: their lines must not be the victim
  input  wire                  bh1_valid_i,
  input  wire [     TAG_W-1:0] bh1_tag_i,
  input  wire                  bh0_valid_i,
  input  wire [     TAG_W-1:0] bh0_tag_i,
  // Result
  output wire                  hit_o,        // a good valid way holds the line
  output wire [     WAY_W-1:0] way_o,        // hit way; on a miss: allocate or victim
  output wire                  alloc_ok_o,   // miss with an empty way (way_o)
  output wire                  vic_ok_o,     // miss, no empty way, way_o is an eligible victim
  output wire                  busy_any_o,   // some good way is busy (a victim being evicted)
  output wire [           2:0] state_o,      // state of the hit way, DIR_I on a miss
  output wire [           3:0] owner_o,      // owner or forwarder of the hit way
  output wire [     N_CCP-1:0] sharers_o,    // holders of the hit way
  output wire                  rec_o,        // some way is recoverable
  output wire [     WAY_W-1:0] rec_way_o,    // the lowest recoverable way
  output wire                  rec_live_o,   // ... its valid bit
  output wire                  rec_hit_o,    // ... valid, with the tag tag_i
  output wire [     TAG_W-1:0] rec_tag_o,    // ... its tag
  output wire                  rec_state_o,  // ... its state word decoded (a corrupt code)
  output wire                  fence_o,      // some way's tag word is lost
  output wire [     WAY_W-1:0] fence_way_o   // the lowest such way
);

  `include "ehn_defs.vh"

  // Entry layout, low bits first: sharers, owner, state, tag, valid.
  localparam ENT_SH_LSB = 0;
  localparam ENT_OW_LSB = ENT_SH_LSB + N_CCP;
  localparam ENT_ST_LSB = ENT_OW_LSB + CCP_PORT_W;
  localparam ENT_TG_LSB = ENT_ST_LSB + DIR_ST_W;
  localparam ENT_V_BIT = ENT_TG_LSB + TAG_W;

  generate
    if (ENT_W != ENT_V_BIT + 1 || WAY_W != $clog2(
            WAYS
        ) || DIR_ST_W != 3 || CCP_PORT_W != 4 || PROTO_W != 2) begin : g_bad_layout
      $error("ehn_sf_match: ENT_W or the field widths do not match the entry layout");
    end
  endgenerate

  // Codes the mode lacks (doc/protocol.rst, Directory states).
  wire            mode_moesi = (mode_i == PROTO_MOESI);
  wire            mode_mesif = (mode_i == PROTO_MESIF);

  wire [WAYS-1:0] mt_hit_vec;
  wire [WAYS-1:0] mt_empty_vec;
  wire [WAYS-1:0] mt_busy_vec;
  wire [WAYS-1:0] mt_elig_vec;
  wire [WAYS-1:0] mt_rec_vec;
  wire [WAYS-1:0] mt_valid_vec;
  wire [WAYS-1:0] mt_tageq_vec;

  genvar way_g;
  generate
    for (way_g = 0; way_g < WAYS; way_g = way_g + 1) begin : g_way
      wire [DIR_ST_W-1:0] ent_state = ent_i[way_g*ENT_W+ENT_ST_LSB+:DIR_ST_W];
      wire [   TAG_W-1:0] ent_tag = ent_i[way_g*ENT_W+ENT_TG_LSB+:TAG_W];
      wire                ent_valid = ent_i[way_g*ENT_W+ENT_V_BIT];
      wire                ent_empty = (ent_state == DIR_I);
      wire                ent_busy;
      wire                ent_code_ok;
      wire                ent_good;
      wire                ent_behind;
      // Only the busy flag of the way's state is used here.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DIR_ST_W-1:0] ent_busy_form;
      wire [DIR_ST_W-1:0] ent_base;
      /* verilator lint_on UNUSEDSIGNAL */

      ehn_dir_busy u_busy (
        .state_i  (ent_state),
        .mesif_i  (1'b0),           // busy_o and is_busy_o do not depend on the mode
        .busy_o   (ent_busy_form),
        .base_o   (ent_base),
        .is_busy_o(ent_busy)
      );

      assign ent_code_ok = !((ent_state == DIR_O) && !mode_moesi) &&
                           !((ent_state == DIR_F) && !mode_mesif) &&
                           !((ent_state == 3'd7) && !mode_moesi && !mode_mesif);
      assign ent_good = !lost_i[way_g] && !lost_i[WAYS+way_g] && ent_code_ok &&
                        (ent_valid == !ent_empty);

      // The line of a lookup accepted one or two cycles later is not evicted: that lookup
      // read the row before this lookup's update and would not see the way busy.
      assign ent_behind = (bh1_valid_i && (ent_tag == bh1_tag_i)) ||
                          (bh0_valid_i && (ent_tag == bh0_tag_i));
      assign mt_tageq_vec[way_g] = (ent_tag == tag_i);
      assign mt_valid_vec[way_g] = ent_valid;
      assign mt_hit_vec[way_g] = ent_good && !ent_empty && mt_tageq_vec[way_g];
      assign mt_empty_vec[way_g] = ent_good && ent_empty && !excl_i[way_g];
      assign mt_busy_vec[way_g] = ent_good && ent_busy;
      assign mt_elig_vec[way_g] = ent_good && !ent_empty && !ent_busy && !excl_i[way_g] &&
                                  !ent_behind;
      assign mt_rec_vec[way_g] = !lost_i[WAYS+way_g] && !ent_good;
    end
  endgenerate

  // Hit fields: AND-OR over the hit vector. At most one good way holds a line (the protocol
  // engine allocates only into a way reported empty); the bound checker asserts it.
  // The tag is not selected: it is the lookup's own.
  reg     [ENT_TG_LSB-1:0] mt_hit_ent;
  integer                  way_i;

  always @* begin
    mt_hit_ent = {ENT_TG_LSB{1'b0}};
    for (way_i = 0; way_i < WAYS; way_i = way_i + 1) begin
      mt_hit_ent = mt_hit_ent | (ent_i[way_i*ENT_W+:ENT_TG_LSB] & {ENT_TG_LSB{mt_hit_vec[way_i]}});
    end
  end

  wire [WAY_W-1:0] mt_hit_way;
  wire [WAY_W-1:0] mt_empty_way;
  wire             mt_empty_any;
  wire [WAY_W-1:0] mt_plru_way;
  wire [WAY_W-1:0] mt_elig_way;
  wire             mt_elig_any;
  reg              mt_plru_elig;
  wire [WAY_W-1:0] mt_victim_way;

  ehn_onehot_enc #(
    .N(WAYS)
  ) u_hit_enc (
    .onehot_i(mt_hit_vec),
    .idx_o   (mt_hit_way)
  );

  ehn_prio_enc #(
    .N(WAYS)
  ) u_empty_enc (
    .req_i  (mt_empty_vec),
    .valid_o(mt_empty_any),
    .idx_o  (mt_empty_way)
  );

  ehn_sf_plru_victim #(
    .WAYS(WAYS)
  ) u_victim (
    .plru_i  (plru_i),
    .victim_o(mt_plru_way)
  );

  ehn_prio_enc #(
    .N(WAYS)
  ) u_elig_enc (
    .req_i  (mt_elig_vec),
    .valid_o(mt_elig_any),
    .idx_o  (mt_elig_way)
  );

  // Eligibility of the PLRU leaf: a WAYS:1 select of the eligible mask by the walk's result.
  always @* begin
    mt_plru_elig = 1'b0;
    for (way_i = 0; way_i < WAYS; way_i = way_i + 1) begin
      if (mt_plru_way == way_i[WAY_W-1:0]) begin
        mt_plru_elig = mt_elig_vec[way_i];
      end
    end
  end

  assign mt_victim_way = (mt_plru_elig || !mt_elig_any) ? mt_plru_way : mt_elig_way;

  assign hit_o         = |mt_hit_vec;
  assign way_o         = hit_o ? mt_hit_way : (mt_empty_any ? mt_empty_way : mt_victim_way);
  assign alloc_ok_o    = !hit_o && mt_empty_any;
  assign vic_ok_o      = !hit_o && !mt_empty_any && mt_elig_any;
  assign busy_any_o    = |mt_busy_vec;
  assign state_o       = hit_o ? mt_hit_ent[ENT_ST_LSB+:DIR_ST_W] : DIR_I;
  assign owner_o       = mt_hit_ent[ENT_OW_LSB+:CCP_PORT_W];
  assign sharers_o     = mt_hit_ent[ENT_SH_LSB+:N_CCP];

  // Directory-error fields: the lowest recoverable way (one-hot AND-OR selects) and the
  // lowest tag-lost way.
  wire [ WAYS-1:0] mt_rec_oh;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ WAYS-1:0] mt_rec_above;
  wire             mt_fence_any;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [TAG_W-1:0] mt_rec_tag;

  ehn_first_one #(
    .N(WAYS)
  ) u_rec_first (
    .vec_i  (mt_rec_vec),
    .first_o(mt_rec_oh),
    .above_o(mt_rec_above)
  );

  ehn_onehot_enc #(
    .N(WAYS)
  ) u_rec_enc (
    .onehot_i(mt_rec_oh),
    .idx_o   (rec_way_o)
  );

  always @* begin
    mt_rec_tag = {TAG_W{1'b0}};
    for (way_i = 0; way_i < WAYS; way_i = way_i + 1) begin
      mt_rec_tag = mt_rec_tag | (ent_i[way_i*ENT_W+ENT_TG_LSB+:TAG_W] & {TAG_W{mt_rec_oh[way_i]}});
    end
  end

  assign rec_o       = |mt_rec_vec;
  assign rec_live_o  = |(mt_rec_oh & mt_valid_vec);
  assign rec_hit_o   = |(mt_rec_oh & mt_valid_vec & mt_tageq_vec);
  assign rec_tag_o   = mt_rec_tag;
  assign rec_state_o = |(mt_rec_oh & ~lost_i[WAYS-1:0]);
  assign fence_o     = |lost_i[2*WAYS-1:WAYS];

  ehn_prio_enc #(
    .N(WAYS)
  ) u_fence_enc (
    .req_i  (lost_i[2*WAYS-1:WAYS]),
    .valid_o(mt_fence_any),
    .idx_o  (fence_way_o)
  );

endmodule
