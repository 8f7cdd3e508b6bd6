// ehn_sf_inj: error injection of the snoop filter (HN_ERRINJ SF_SGL / SF_DBL), an XOR mask on
// the row read for one lookup, in front of the L1 decoder.
// The first lookup accepted (lk_fire_i) while inj_sgl_i or inj_dbl_i is high takes the
// injection, with the way inj_way_i and the word inj_tag_i (1: the way's tag word, 0: its
// state word) of that cycle; no later lookup takes it again until both levels have dropped
// (the safety manager clears its level in the cycle after inj_done_o). A lookup killed in L1
// (lk_kill_i) gives it back. At that lookup's L1, row_o is row_i with data bit 0 of the chosen
// word inverted and, for a double error (inj_dbl_i, which wins), data bit 1 too; in the state
// word, bits 0 and 1 are sharer bits, or with inj_st_i the state field's two low bits. The decoder
// reports it as any error of that word: a single one is corrected, a double one makes the
// way recoverable (state word) or tag-lost (tag word), and the protocol engine recovers or
// fences as for a real error. The stored row is not changed by the injection itself.
// inj_done_o: pulse in the lookup's L2 cycle (one cycle after the flipped read reached L1).
// Depth: one XOR per row bit on the read data path; the mask is an AND-OR of registers.
// Latency: mask in the cycle after acceptance (L1). Handshakes: none.

module ehn_sf_inj #(
  parameter ROW_W   = 837,  // bits of one stored row
  parameter WAYS    = 16,   // ways per row
  parameter WAY_CW  = 51,   // bits of one way (state word, then tag word)
  parameter META_CW = 21,   // bits of the state word (the tag word starts above it)
  parameter ST_OFF  = 7     // data bit of the state field in the state word (sharers at 0)
) (
  input  wire                                       clk,
  input  wire                                       rst_n,
  // Lookup acceptance (L0) and kill (L1) of the snoop filter
  input  wire                                       lk_fire_i,
  input  wire                                       lk_kill_i,
  // Injection levels and target from the safety manager, and the report
  input  wire                                       inj_sgl_i,   // flip one bit of the next read
  input  wire                                       inj_dbl_i,   // flip two bits (wins)
  input  wire [((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] inj_way_i,   // the way
  input  wire                                       inj_tag_i,   // 1: its tag word, 0: state word
  input  wire                                       inj_st_i,    // state word: 1 state bits
  output reg                                        inj_done_o,  // pulse: the lookup is in L2
  // Row read (L1) in and out
  input  wire [                          ROW_W-1:0] row_i,
  output wire [                          ROW_W-1:0] row_o
);

  localparam WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;

  generate
    if (WAYS * WAY_CW > ROW_W || META_CW + 2 > WAY_CW || META_CW < 2) begin : g_bad_layout
      $error("ehn_sf_inj: the way layout does not fit the row");
    end
  endgenerate

  reg             inj_used_q;  // taken by a lookup while a level is still high
  reg             inj_l1_q;  // the lookup now in L1 took the injection
  reg             inj_dbl_l1_q;  // ... a double one
  reg             inj_tag_l1_q;  // ... into the tag word
  reg             inj_st_l1_q;  // ... into the state field of the state word
  reg  [WAYS-1:0] inj_way_l1_q;  // ... of this way (one-hot)
  wire            inj_req;
  wire            inj_take;
  wire            inj_void_l1;
  wire [WAYS-1:0] inj_way_oh;

  assign inj_req     = inj_sgl_i || inj_dbl_i;
  assign inj_take    = lk_fire_i && inj_req && !inj_used_q;
  assign inj_void_l1 = inj_l1_q && lk_kill_i;

  genvar way_g;
  generate
    for (way_g = 0; way_g < WAYS; way_g = way_g + 1) begin : g_oh
      localparam [WAY_W-1:0] WAY_IDX = way_g;
      assign inj_way_oh[way_g] = (inj_way_i == WAY_IDX);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_used_q   <= 1'b0;
      inj_l1_q     <= 1'b0;
      inj_dbl_l1_q <= 1'b0;
      inj_done_o   <= 1'b0;
    end else begin
      inj_used_q   <= inj_req && ((inj_used_q && !inj_void_l1) || inj_take);
      inj_l1_q     <= inj_take;
      inj_dbl_l1_q <= inj_take && inj_dbl_i;
      inj_done_o   <= inj_l1_q && !lk_kill_i;
    end
  end

  always @(posedge clk) begin
    if (inj_take) begin
      inj_tag_l1_q <= inj_tag_i;
      inj_st_l1_q  <= inj_st_i;
      inj_way_l1_q <= inj_way_oh;
    end
  end

  // Mask: per way, data bits 0 and 1 of its state word or of its tag word.
  wire [ROW_W-1:0] inj_mask;

  generate
    for (way_g = 0; way_g < WAYS; way_g = way_g + 1) begin : g_mask
      wire               sel = inj_l1_q && inj_way_l1_q[way_g];
      wire [META_CW-1:0] bits = {{(META_CW - 2) {1'b0}}, inj_dbl_l1_q, 1'b1};
      assign inj_mask[way_g*WAY_CW+:META_CW] =
          ({META_CW{sel && !inj_tag_l1_q && !inj_st_l1_q}} & bits) |
          ({META_CW{sel && !inj_tag_l1_q && inj_st_l1_q}} & (bits << ST_OFF));
      assign inj_mask[way_g*WAY_CW+META_CW+:2] = {2{sel && inj_tag_l1_q}} & {inj_dbl_l1_q, 1'b1};
      assign inj_mask[way_g*WAY_CW+META_CW+2+:WAY_CW-META_CW-2] = {(WAY_CW - META_CW - 2) {1'b0}};
    end
    if (ROW_W > WAYS * WAY_CW) begin : g_mask_top
      assign inj_mask[ROW_W-1:WAYS*WAY_CW] = {(ROW_W - WAYS * WAY_CW) {1'b0}};
    end
  endgenerate

  assign row_o = row_i ^ inj_mask;

endmodule
