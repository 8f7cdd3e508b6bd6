// ehn_atomic_alu: the far-atomic ALU, two register ranks.
// Input register (loaded with ld_in_i): old word a, operand b, swap value c (64 bits; 32-bit
// operands arrive sign- or zero-extended) and the operation decoded one-hot over AOP_ADD to
// AOP_UMAX (all zero for an illegal aop). Stage A computes from the input register alone, in
// 32-bit halves side by side (no carry chain over 33 bits): the low sum and its carry, the
// high sum with carry-in 0 and 1, the high (signed operations: bit 63 inverted) and low
// unsigned compares and equalities; the AND / OR / XOR / SWAP result; the two candidates of
// the compare-selected operations (CAS: c on a match, else a; min / max: the value taken when
// a < b, and the other one). Output register (loaded with ld_out_i): those results. Stage B
// (combinational, about seven levels after the output register): the halves joined (carry
// select, compare and equality), the result word and the write flag (clear for a CAS that
// did not match and for an illegal aop).
// Latency: res_o and write_o are valid in the cycle after the output register is loaded, two
// cycles after the input register is loaded. Handshakes: none (the caller's stage enables).

module ehn_atomic_alu (
  clk,
  ld_in_i,
  a_i,
  b_i,
  c_i,
  op_oh_i,
  ld_out_i,
  res_o,
  write_o
);

  `include "ehn_defs.vh"

  localparam N_AOP = 10;  // AOP_ADD to AOP_UMAX
  localparam W = 64;  // word
  localparam H = 32;  // half word

  // Core clock (datapath registers only: no reset)
  input wire clk;
  // Input register
  input wire ld_in_i;
  input wire [W-1:0] a_i;  // old word
  input wire [W-1:0] b_i;  // operand (CAS: compare value)
  input wire [W-1:0] c_i;  // CAS swap value
  input wire [N_AOP-1:0] op_oh_i;  // operation, one-hot by AOP_* value; zero: illegal
  // Output register
  input wire ld_out_i;
  output wire [W-1:0] res_o;  // result word
  output wire write_o;  // the result is to be written

  // -------------------------------------------------------------------------
  // Input register
  // -------------------------------------------------------------------------
  reg [    W-1:0] alu_a_q;
  reg [    W-1:0] alu_b_q;
  reg [    W-1:0] alu_c_q;
  reg [N_AOP-1:0] alu_op_q;

  always @(posedge clk) begin
    if (ld_in_i) begin
      alu_a_q  <= a_i;
      alu_b_q  <= b_i;
      alu_c_q  <= c_i;
      alu_op_q <= op_oh_i;
    end
  end

  // -------------------------------------------------------------------------
  // Stage A: arithmetic in halves, compare, logic, candidates
  // -------------------------------------------------------------------------
  wire         alu_add;
  wire         alu_and;
  wire         alu_or;
  wire         alu_xor;
  wire         alu_swap;
  wire         alu_cas;
  wire         alu_min;
  wire         alu_max;
  wire         alu_signed;
  wire [H-1:0] alu_flip;
  wire         alu_carry_lo;
  wire [H-1:0] alu_sum_lo;
  wire [H-1:0] alu_sum_hi0;
  wire [H-1:0] alu_sum_hi1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire         alu_cin_unused;  // bit 0 of the carry-in add: always 0
  /* verilator lint_on UNUSEDSIGNAL */
  wire         alu_lt_hi;
  wire         alu_lt_lo;
  wire         alu_eq_hi;
  wire         alu_eq_lo;
  wire [W-1:0] alu_logic;
  wire [W-1:0] alu_cand_t;
  wire [W-1:0] alu_cand_f;

  assign alu_add = alu_op_q[AOP_ADD];
  assign alu_and = alu_op_q[AOP_AND];
  assign alu_or = alu_op_q[AOP_OR];
  assign alu_xor = alu_op_q[AOP_XOR];
  assign alu_swap = alu_op_q[AOP_SWAP];
  assign alu_cas = alu_op_q[AOP_CAS];
  assign alu_min = alu_op_q[AOP_SMIN] | alu_op_q[AOP_UMIN];
  assign alu_max = alu_op_q[AOP_SMAX] | alu_op_q[AOP_UMAX];
  assign alu_signed = alu_op_q[AOP_SMIN] | alu_op_q[AOP_SMAX];

  // Carry select: the high half is added for both carries; stage B picks one.
  assign {alu_carry_lo, alu_sum_lo} = {1'b0, alu_a_q[H-1:0]} + {1'b0, alu_b_q[H-1:0]};
  assign alu_sum_hi0 = alu_a_q[W-1:H] + alu_b_q[W-1:H];
  // a + b + 1 as one 33-bit add: a carry-in bit below both operands.
  assign {alu_sum_hi1, alu_cin_unused} = {alu_a_q[W-1:H], 1'b1} + {alu_b_q[W-1:H], 1'b1};

  // A signed compare is the unsigned compare with the sign bit (bit 63) inverted.
  assign alu_flip = {alu_signed, {(H - 1) {1'b0}}};
  assign alu_lt_hi = (alu_a_q[W-1:H] ^ alu_flip) < (alu_b_q[W-1:H] ^ alu_flip);
  assign alu_lt_lo = (alu_a_q[H-1:0] < alu_b_q[H-1:0]);
  assign alu_eq_hi = (alu_a_q[W-1:H] == alu_b_q[W-1:H]);
  assign alu_eq_lo = (alu_a_q[H-1:0] == alu_b_q[H-1:0]);

  assign alu_logic = ({W{alu_and}} & (alu_a_q & alu_b_q)) |
                     ({W{alu_or}} & (alu_a_q | alu_b_q)) |
                     ({W{alu_xor}} & (alu_a_q ^ alu_b_q)) |
                     ({W{alu_swap}} & alu_b_q);

  // Candidate taken when the test holds (CAS: a == b; min / max: a < b), and otherwise.
  assign alu_cand_t = ({W{alu_cas}} & alu_c_q) |
                      ({W{alu_min}} & alu_a_q) |
                      ({W{alu_max}} & alu_b_q);
  assign alu_cand_f = ({W{alu_cas}} & alu_a_q) |
                      ({W{alu_min}} & alu_b_q) |
                      ({W{alu_max}} & alu_a_q);

  // -------------------------------------------------------------------------
  // Output register
  // -------------------------------------------------------------------------
  reg         alu_carry_lo_q;
  reg [H-1:0] alu_sum_lo_q;
  reg [H-1:0] alu_sum_hi0_q;
  reg [H-1:0] alu_sum_hi1_q;
  reg         alu_lt_hi_q;
  reg         alu_lt_lo_q;
  reg         alu_eq_hi_q;
  reg         alu_eq_lo_q;
  reg [W-1:0] alu_logic_q;
  reg [W-1:0] alu_cand_t_q;
  reg [W-1:0] alu_cand_f_q;
  reg         alu_add_q;
  reg         alu_logic_sel_q;
  reg         alu_cmp_sel_q;
  reg         alu_cas_q;

  always @(posedge clk) begin
    if (ld_out_i) begin
      alu_carry_lo_q  <= alu_carry_lo;
      alu_sum_lo_q    <= alu_sum_lo;
      alu_sum_hi0_q   <= alu_sum_hi0;
      alu_sum_hi1_q   <= alu_sum_hi1;
      alu_lt_hi_q     <= alu_lt_hi;
      alu_lt_lo_q     <= alu_lt_lo;
      alu_eq_hi_q     <= alu_eq_hi;
      alu_eq_lo_q     <= alu_eq_lo;
      alu_logic_q     <= alu_logic;
      alu_cand_t_q    <= alu_cand_t;
      alu_cand_f_q    <= alu_cand_f;
      alu_add_q       <= alu_add;
      alu_logic_sel_q <= alu_and | alu_or | alu_xor | alu_swap;
      alu_cmp_sel_q   <= alu_cas | alu_min | alu_max;
      alu_cas_q       <= alu_cas;
    end
  end

  // -------------------------------------------------------------------------
  // Stage B: halves joined, result select, write flag
  // -------------------------------------------------------------------------
  wire [W-1:0] alu_sum;
  wire         alu_lt;
  wire         alu_eq;
  wire         alu_test;
  wire [W-1:0] alu_cmp_res;

  assign alu_sum = {alu_carry_lo_q ? alu_sum_hi1_q : alu_sum_hi0_q, alu_sum_lo_q};
  assign alu_lt = alu_lt_hi_q | (alu_eq_hi_q & alu_lt_lo_q);
  assign alu_eq = alu_eq_hi_q & alu_eq_lo_q;
  assign alu_test = alu_cas_q ? alu_eq : alu_lt;
  assign alu_cmp_res = alu_test ? alu_cand_t_q : alu_cand_f_q;

  assign res_o = ({W{alu_add_q}} & alu_sum) |
                 ({W{alu_logic_sel_q}} & alu_logic_q) |
                 ({W{alu_cmp_sel_q}} & alu_cmp_res);

  // An illegal aop selects no group: no write. A CAS without a match writes nothing (its
  // result is the old word, so the flag only saves the merge).
  assign write_o = (alu_add_q | alu_logic_sel_q | alu_cmp_sel_q) & !(alu_cas_q & !alu_eq);

endmodule
