// ehn_atomic_alu: the far-atomic ALU, two register ranks.
// Input register (loaded with ld_in_i): old word a, operand b, swap value c (64 bits; 32-bit
// operands arrive sign- or zero-extended) and the operation decoded one-hot over AOP_ADD to
// AOP_UMAX (all zero for an illegal aop). Stage A computes from the input register alone: the
// 64-bit sum, one 64-bit unsigned compare a < b (signed operations invert bit 63 of both),
// equality, the AND / OR / XOR / SWAP result, and the two candidates of the compare-selected
// operations (CAS: c on a match, else a; min / max: the value taken when a < b, and the
// other one). Output register (loaded with ld_out_i): those results. Stage B (combinational,
// about four levels after the output register): the result word and the write flag (clear for
// a CAS that did not match and for an illegal aop).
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
  localparam W = 64;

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
  // Stage A: arithmetic, compare, logic, candidates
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
  wire [W-1:0] alu_flip;
  wire [W-1:0] alu_sum;
  wire         alu_lt;
  wire         alu_eq;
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

  assign alu_sum = alu_a_q + alu_b_q;
  // A signed compare is the unsigned compare of both values with the sign bit inverted.
  assign alu_flip = {alu_signed, {(W - 1) {1'b0}}};
  assign alu_lt = (alu_a_q ^ alu_flip) < (alu_b_q ^ alu_flip);
  assign alu_eq = (alu_a_q == alu_b_q);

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
  reg [W-1:0] alu_sum_q;
  reg [W-1:0] alu_logic_q;
  reg [W-1:0] alu_cand_t_q;
  reg [W-1:0] alu_cand_f_q;
  reg         alu_lt_q;
  reg         alu_eq_q;
  reg         alu_add_q;
  reg         alu_logic_sel_q;
  reg         alu_cmp_sel_q;
  reg         alu_cas_q;

  always @(posedge clk) begin
    if (ld_out_i) begin
      alu_sum_q       <= alu_sum;
      alu_logic_q     <= alu_logic;
      alu_cand_t_q    <= alu_cand_t;
      alu_cand_f_q    <= alu_cand_f;
      alu_lt_q        <= alu_lt;
      alu_eq_q        <= alu_eq;
      alu_add_q       <= alu_add;
      alu_logic_sel_q <= alu_and | alu_or | alu_xor | alu_swap;
      alu_cmp_sel_q   <= alu_cas | alu_min | alu_max;
      alu_cas_q       <= alu_cas;
    end
  end

  // -------------------------------------------------------------------------
  // Stage B: result select and write flag
  // -------------------------------------------------------------------------
  wire         alu_test;
  wire [W-1:0] alu_cmp_res;

  assign alu_test = alu_cas_q ? alu_eq_q : alu_lt_q;
  assign alu_cmp_res = alu_test ? alu_cand_t_q : alu_cand_f_q;

  assign res_o = ({W{alu_add_q}} & alu_sum_q) |
                 ({W{alu_logic_sel_q}} & alu_logic_q) |
                 ({W{alu_cmp_sel_q}} & alu_cmp_res);

  // An illegal aop selects no group: no write.
  assign write_o = (alu_add_q | alu_logic_sel_q | alu_cmp_sel_q) & !(alu_cas_q & !alu_eq_q);

endmodule
