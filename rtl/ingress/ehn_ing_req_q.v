// ehn_ing_req_q: request front end of one coherent port (REQ, client to home).
// Checks even parity over {opcode, txnid, addr, aop, asize} and the opcode of every REQ
// transfer in its handshake cycle and writes good requests into a four-entry request queue;
// a request with bad parity or an illegal opcode (9 to 15) is taken and dropped, and pulses
// flt_parity_o or flt_illegal_o (combinational, in the handshake cycle).
// ccp_req_ready_o is low while the queue is full or cfg_en_i is 0, so a request then waits at
// the client. Each queue entry also holds has_data (PutM, PutO, PutV, Atomic).
// Latency: a request taken in cycle 0 is at the queue head in cycle 1.
// Handshakes: REQ is valid/ready; the head is valid/ready (head_pop_i is the ready and is
// only acted on while head_valid_o is high).

module ehn_ing_req_q (
  clk,
  rst_n,
  cfg_en_i,
  ccp_req_valid_i,
  ccp_req_ready_o,
  ccp_req_opcode_i,
  ccp_req_txnid_i,
  ccp_req_addr_i,
  ccp_req_aop_i,
  ccp_req_asize_i,
  ccp_req_par_i,
  head_valid_o,
  head_pop_i,
  head_opcode_o,
  head_txnid_o,
  head_addr_o,
  head_aop_o,
  head_asize_o,
  head_has_data_o,
  flt_parity_o,
  flt_illegal_o
);

  parameter PA_W = 40;  // physical address width

  `include "ehn_defs.vh"

  localparam REQ_Q_DEPTH = 4;
  // Fields covered by the REQ parity bit
  localparam REQ_PAR_W = CCP_REQ_OPC_W + CCP_TXN_W + PA_W + CCP_AOP_W + CCP_ASIZE_W;
  // Queue entry: the covered fields and has_data
  localparam REQ_ENT_W = REQ_PAR_W + 1;
  localparam REQ_CNT_W = $clog2(REQ_Q_DEPTH + 1);

  // Core clock and reset
  input wire clk;
  input wire rst_n;
  // Configuration: HN_CTRL.EN
  input wire cfg_en_i;
  // REQ link of this port
  input wire ccp_req_valid_i;
  output wire ccp_req_ready_o;
  input wire [CCP_REQ_OPC_W-1:0] ccp_req_opcode_i;
  input wire [CCP_TXN_W-1:0] ccp_req_txnid_i;
  input wire [PA_W-1:0] ccp_req_addr_i;
  input wire [CCP_AOP_W-1:0] ccp_req_aop_i;
  input wire [CCP_ASIZE_W-1:0] ccp_req_asize_i;
  input wire ccp_req_par_i;
  // Queue head, to the arbiter
  output wire head_valid_o;
  input wire head_pop_i;
  output wire [CCP_REQ_OPC_W-1:0] head_opcode_o;
  output wire [CCP_TXN_W-1:0] head_txnid_o;
  output wire [PA_W-1:0] head_addr_o;
  output wire [CCP_AOP_W-1:0] head_aop_o;
  output wire [CCP_ASIZE_W-1:0] head_asize_o;
  output wire head_has_data_o;  // head request waits for a data slot
  // Fault events of the handshake cycle
  output wire flt_parity_o;
  output wire flt_illegal_o;

  generate
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_ing_req_q: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Cycle 0: REQ handshake, parity and opcode check
  // -------------------------------------------------------------------------
  wire                 ing_q_in_ready;
  wire                 ing_req_take_s0;
  wire [REQ_PAR_W-1:0] ing_req_fields_s0;
  wire                 ing_req_par_calc_s0;
  wire                 ing_req_par_err_s0;
  wire                 ing_req_opc_illegal_s0;
  reg                  ing_req_has_data_s0;
  wire                 ing_req_push_s0;
  wire [REQ_ENT_W-1:0] ing_q_out_data;
  wire [REQ_CNT_W-1:0] ing_q_count;

  // The queue's in_ready is its registered "not full"; cfg_en_i is a register too.
  assign ccp_req_ready_o = ing_q_in_ready && cfg_en_i;
  assign ing_req_take_s0 = ccp_req_valid_i && ccp_req_ready_o;

  assign ing_req_fields_s0 = {
    ccp_req_opcode_i, ccp_req_txnid_i, ccp_req_addr_i, ccp_req_aop_i, ccp_req_asize_i
  };

  ehn_parity #(
    .WIDTH(REQ_PAR_W)
  ) u_req_par (
    .data_i(ing_req_fields_s0),
    .par_o (ing_req_par_calc_s0)
  );

  assign ing_req_par_err_s0     = ing_req_par_calc_s0 != ccp_req_par_i;
  // Opcodes 9 to 15 are illegal: bit 3 set with any lower bit set.
  assign ing_req_opc_illegal_s0 = ccp_req_opcode_i[3] && (ccp_req_opcode_i[2:0] != 3'd0);

  always @* begin
    ing_req_has_data_s0 = 1'b0;
    case (ccp_req_opcode_i)
      REQ_PUTM:   ing_req_has_data_s0 = 1'b1;
      REQ_PUTO:   ing_req_has_data_s0 = 1'b1;
      REQ_PUTV:   ing_req_has_data_s0 = 1'b1;
      REQ_ATOMIC: ing_req_has_data_s0 = 1'b1;
      default:    ing_req_has_data_s0 = 1'b0;
    endcase
  end

  // A bad request is taken (ready does not depend on the check) and not written.
  assign ing_req_push_s0 = ing_req_take_s0 && !ing_req_par_err_s0 && !ing_req_opc_illegal_s0;
  assign flt_parity_o    = ing_req_take_s0 && ing_req_par_err_s0;
  assign flt_illegal_o   = ing_req_take_s0 && !ing_req_par_err_s0 && ing_req_opc_illegal_s0;

  // -------------------------------------------------------------------------
  // Request queue; its head is the cycle-1 arbitration input
  // -------------------------------------------------------------------------
  ehn_fifo #(
    .WIDTH(REQ_ENT_W),
    .DEPTH(REQ_Q_DEPTH)
  ) u_req_q (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (ing_req_push_s0),
    .in_ready_o (ing_q_in_ready),
    .in_data_i  ({ing_req_fields_s0, ing_req_has_data_s0}),
    .out_valid_o(head_valid_o),
    .out_ready_i(head_pop_i),
    .out_data_o (ing_q_out_data),
    .count_o    (ing_q_count)
  );

  assign {head_opcode_o, head_txnid_o, head_addr_o, head_aop_o, head_asize_o,
          head_has_data_o} = ing_q_out_data;

  // The occupancy is not used here (ready is the queue's own registered "not full").
  wire ing_unused_count;
  assign ing_unused_count = ^ing_q_count;

endmodule
