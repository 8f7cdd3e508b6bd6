// ehn_sf_inj: error injection of the snoop filter (HN_ERRINJ SF_SGL / SF_DBL), an XOR mask on
// the row read for one lookup, in front of the L1 decoder.
// The first lookup accepted (lk_fire_i) while inj_sgl_i or inj_dbl_i is high takes the
// injection; no later lookup takes it again until both levels have dropped (the safety manager
// clears its level in the cycle after inj_done_o). A lookup killed in L1 (lk_kill_i) gives it
// back. At that lookup's L1, row_o is row_i with bit FLIP_LSB inverted and, for a double
// error (inj_dbl_i, which wins), bit FLIP_LSB + 1 too. The snoop filter points FLIP_LSB at
// data bit 0 of the PLRU code word: the decoder reports a single or double error as for a way
// (flt_corr / flt_uncorr with the lookup's result), and no way is poisoned, so an injection
// never starts the directory-error recovery, which rewrites a way and loses the holders of
// the line it held. The stored row is not changed.
// inj_done_o: pulse in the lookup's L2 cycle (one cycle after the flipped read reached L1).
// Depth: one XOR on two bits of the read data path; the mask comes from registers.
// Latency: mask in the cycle after acceptance (L1). Handshakes: none.

module ehn_sf_inj #(
  parameter ROW_W    = 741,  // bits of one stored row
  parameter FLIP_LSB = 720   // first bit flipped (data bit 0 of the PLRU code word)
) (
  input  wire             clk,
  input  wire             rst_n,
  // Lookup acceptance (L0) and kill (L1) of the snoop filter
  input  wire             lk_fire_i,
  input  wire             lk_kill_i,
  // Injection levels from the safety manager, and the report
  input  wire             inj_sgl_i,   // flip one bit of the next lookup's read
  input  wire             inj_dbl_i,   // flip two bits (wins over inj_sgl_i)
  output reg              inj_done_o,  // pulse: the lookup that took it is in L2
  // Row read (L1) in and out
  input  wire [ROW_W-1:0] row_i,
  output wire [ROW_W-1:0] row_o
);

  generate
    if (FLIP_LSB < 0 || FLIP_LSB + 2 > ROW_W) begin : g_bad_flip
      $error("ehn_sf_inj: FLIP_LSB + 1 must be a bit of the row");
    end
  endgenerate

  reg  inj_used_q;  // taken by a lookup while a level is still high
  reg  inj_l1_q;  // the lookup now in L1 took the injection
  reg  inj_dbl_l1_q;  // ... a double one
  wire inj_req;
  wire inj_take;
  wire inj_void_l1;

  assign inj_req     = inj_sgl_i || inj_dbl_i;
  assign inj_take    = lk_fire_i && inj_req && !inj_used_q;
  assign inj_void_l1 = inj_l1_q && lk_kill_i;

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

  wire [ROW_W-1:0] inj_mask;

  assign inj_mask = {{(ROW_W - FLIP_LSB - 2) {1'b0}}, inj_dbl_l1_q, inj_l1_q, {FLIP_LSB{1'b0}}};
  assign row_o    = row_i ^ inj_mask;

endmodule
