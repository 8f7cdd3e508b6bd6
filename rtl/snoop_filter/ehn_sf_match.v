// ehn_sf_match: snoop-filter lookup stage L2 logic: tag compare, hit select, allocation and
// back-invalidation victim choice.
// A way hits when its state is not DIR_I, it decoded without an uncorrectable error and its
// tag equals tag_i (a busy way hits too). On a hit the way's state, owner and sharers are
// returned. On a miss the state is DIR_I and way_o is the lowest empty way (state DIR_I, no
// uncorrectable error, not in excl_i) with alloc_ok_o set; else the victim with vic_ok_o set
// when one is eligible; else the PLRU leaf. A victim is eligible when its state is DIR_S,
// DIR_EM, DIR_O or DIR_F (valid and not busy), it is not poisoned, not in excl_i (ways that
// the two same-set lookups ahead, whose updates are not in this row, hit or allocate) and its
// tag differs from the tag of each same-set lookup one or two behind (bh1, bh0). The victim
// is the PLRU leaf when eligible, else the lowest eligible way.
// uncorr_o: some way of the set has an uncorrectable error; busy_any_o: some way is busy.
// Depth: tag XOR, a TAG_W-input AND and a WAYS-input AND-OR for the hit fields (about 12
// levels for 16 ways and 23 tag bits); the behind-tag compares run beside the hit compare and
// feed the eligible mask, a WAYS-input priority encoder and a 2:1 multiplexer after the PLRU
// walk. Latency: combinational; the caller registers the outputs. Handshakes: none.

module ehn_sf_match (
  ent_i,
  poison_i,
  excl_i,
  plru_i,
  tag_i,
  bh1_valid_i,
  bh1_tag_i,
  bh0_valid_i,
  bh0_tag_i,
  hit_o,
  way_o,
  alloc_ok_o,
  vic_ok_o,
  busy_any_o,
  state_o,
  owner_o,
  sharers_o,
  uncorr_o,
  uncorr_way_o
);

  parameter N_CCP = 8;  // coherent ports: sharer-vector width
  parameter WAYS = 16;  // ways per set
  parameter TAG_W = 23;  // tag bits of an entry

  `include "ehn_defs.vh"

  localparam WAY_W = $clog2(WAYS);
  // Entry layout, low bits first: sharers, owner, state, tag.
  localparam ENT_SH_LSB = 0;
  localparam ENT_OW_LSB = ENT_SH_LSB + N_CCP;
  localparam ENT_ST_LSB = ENT_OW_LSB + CCP_PORT_W;
  localparam ENT_TG_LSB = ENT_ST_LSB + DIR_ST_W;
  localparam ENT_W = ENT_TG_LSB + TAG_W;

  // Decoded set row and the lookup's tag
  input wire [WAYS*ENT_W-1:0] ent_i;  // way w at [w*ENT_W +: ENT_W]
  input wire [WAYS-1:0] poison_i;  // ways with an uncorrectable error
  input wire [WAYS-1:0] excl_i;  // ways not to offer for allocation or as victim
  input wire [WAYS-2:0] plru_i;  // tree PLRU node bits
  input wire [TAG_W-1:0] tag_i;  // tag of the looked-up line
  // Same-set lookups one (bh1) and two (bh0) behind: their lines must not be the victim
  input wire bh1_valid_i;
  input wire [TAG_W-1:0] bh1_tag_i;
  input wire bh0_valid_i;
  input wire [TAG_W-1:0] bh0_tag_i;
  // Result
  output wire hit_o;  // a valid way holds the line
  output wire [WAY_W-1:0] way_o;  // hit way; on a miss the way to allocate or the victim
  output wire alloc_ok_o;  // miss with an empty way (way_o)
  output wire vic_ok_o;  // miss, no empty way, way_o is an eligible victim
  output wire busy_any_o;  // some way is busy (a victim being evicted)
  output wire [DIR_ST_W-1:0] state_o;  // state of the hit way, DIR_I on a miss
  output wire [CCP_PORT_W-1:0] owner_o;  // owner or forwarder of the hit way, 0 on a miss
  output wire [N_CCP-1:0] sharers_o;  // holders of the hit way, 0 on a miss
  output wire uncorr_o;  // some way has an uncorrectable error
  output wire [WAY_W-1:0] uncorr_way_o;  // the lowest such way (for the fault report)

  wire [WAYS-1:0] mt_hit_vec;
  wire [WAYS-1:0] mt_empty_vec;
  wire [WAYS-1:0] mt_busy_vec;
  wire [WAYS-1:0] mt_elig_vec;

  genvar way_g;
  generate
    for (way_g = 0; way_g < WAYS; way_g = way_g + 1) begin : g_way
      wire [DIR_ST_W-1:0] ent_state;
      wire [   TAG_W-1:0] ent_tag;
      wire                ent_empty;
      wire                ent_busy;
      wire                ent_behind;

      assign ent_state = ent_i[way_g*ENT_W+ENT_ST_LSB+:DIR_ST_W];
      assign ent_tag   = ent_i[way_g*ENT_W+ENT_TG_LSB+:TAG_W];
      assign ent_empty = (ent_state == DIR_I);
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

      // The line of a lookup accepted one or two cycles later is not evicted: that lookup
      // read the row before this lookup's update and would not see the way busy.
      assign ent_behind = (bh1_valid_i && (ent_tag == bh1_tag_i)) ||
                          (bh0_valid_i && (ent_tag == bh0_tag_i));
      assign mt_hit_vec[way_g] = !ent_empty && !poison_i[way_g] && (ent_tag == tag_i);
      assign mt_empty_vec[way_g] = ent_empty && !poison_i[way_g] && !excl_i[way_g];
      assign mt_busy_vec[way_g] = ent_busy && !poison_i[way_g];
      assign mt_elig_vec[way_g] = !ent_empty && !ent_busy && !poison_i[way_g] &&
                                  !excl_i[way_g] && !ent_behind;
    end
  endgenerate

  // Hit fields: AND-OR over the hit vector. At most one way holds a line (the protocol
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
  assign uncorr_o      = |poison_i;

  // Lowest uncorrectable way, reported with uncorr_o (whose OR is computed above).
  /* verilator lint_off UNUSEDSIGNAL */
  wire mt_poison_any;
  /* verilator lint_on UNUSEDSIGNAL */

  ehn_prio_enc #(
    .N(WAYS)
  ) u_poison_enc (
    .req_i  (poison_i),
    .valid_o(mt_poison_any),
    .idx_o  (uncorr_way_o)
  );

endmodule
