// ehn_ing_req_q: request front end of one coherent port (REQ, client to home).
// Checks even parity over {opcode, txnid, addr, aop, asize, crd}, the opcode and a credit
// (crd = 1 needs an outstanding credit of the request's class) on every REQ transfer in its
// handshake cycle and writes every request into a four-entry request queue with has_data
// (PutM, PutO, PutV, Atomic), is_put (Put class), crd (a credit was used), err (bad parity,
// illegal opcode 9 to 15, an ATOMIC with an illegal aop or an address not aligned to its
// size, or a credit without one outstanding: answered ERR at the head) and par (bad parity:
// the txnid is not trusted, the head pairs with its line by order).
// crd_use_o names a credit used by a good request; crd_rel_o a credit used by a dropped one
// (its counted entry is given back). Faults pulse in the handshake cycle (combinational).
// Safety: with inj_par_i the request is taken as a parity error (inj_used_o pulses); while
// fence_i every request is answered ERR and raises no fault. ccp_req_ready_o is low while the
// queue is full, cfg_en_i is 0 or hold_i (the port's soft reset) is 1.
// Latency: a request taken in cycle 0 is at the queue head in cycle 1.
// Handshakes: REQ is valid/ready; the head is valid/ready (head_pop_i is the ready and is
// only acted on while head_valid_o is high); crd_use_o, crd_rel_o and faults are events.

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
  ccp_req_crd_i,
  ccp_req_par_i,
  inj_par_i,
  inj_used_o,
  fence_i,
  hold_i,
  crd_avail_get_i,
  crd_avail_put_i,
  crd_use_o,
  crd_rel_o,
  crd_class_o,
  head_valid_o,
  head_pop_i,
  head_opcode_o,
  head_txnid_o,
  head_addr_o,
  head_aop_o,
  head_asize_o,
  head_has_data_o,
  head_is_put_o,
  head_crd_o,
  head_err_o,
  head_par_o,
  flt_parity_o,
  flt_illegal_o
);

  parameter PA_W = 40;  // physical address width

  `include "ehn_defs.vh"

  localparam REQ_Q_DEPTH = 4;
  // Fields covered by the REQ parity bit, crd the least significant
  localparam REQ_PAR_W = CCP_REQ_OPC_W + CCP_TXN_W + PA_W + CCP_AOP_W + CCP_ASIZE_W + 1;
  // Queue entry: {opcode, txnid, addr, aop, asize, has_data, is_put, crd, err, par}
  localparam REQ_ENT_W = REQ_PAR_W - 1 + 5;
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
  input wire ccp_req_crd_i;
  input wire ccp_req_par_i;
  // Safety manager: parity error injection (level) and its use, isolation fence (level)
  input wire inj_par_i;
  output wire inj_used_o;  // a request was taken as a parity error by the injection
  input wire fence_i;
  input wire hold_i;  // soft reset of the port in progress: REQ not ready
  // Credits of this port outstanding (registered in ehn_ing_crd), and their use
  input wire crd_avail_get_i;
  input wire crd_avail_put_i;
  output wire crd_use_o;  // a good request used a credit of crd_class_o
  output wire crd_rel_o;  // a dropped request used a credit of crd_class_o
  output wire crd_class_o;  // 1: Put class
  // Queue head, to ehn_ing_head
  output wire head_valid_o;
  input wire head_pop_i;
  output wire [CCP_REQ_OPC_W-1:0] head_opcode_o;
  output wire [CCP_TXN_W-1:0] head_txnid_o;
  output wire [PA_W-1:0] head_addr_o;
  output wire [CCP_AOP_W-1:0] head_aop_o;
  output wire [CCP_ASIZE_W-1:0] head_asize_o;
  output wire head_has_data_o;  // the request has two WR_DATA beats
  output wire head_is_put_o;  // Put class
  output wire head_crd_o;  // sent with a credit, which it used
  output wire head_err_o;  // dropped: answer ERR, admit nothing
  output wire head_par_o;  // failed its parity check: txnid not trusted for pairing
  // Fault events of the handshake cycle
  output wire flt_parity_o;
  output wire flt_illegal_o;

  generate
    if (PA_W < 32 || PA_W > 52) begin : g_bad_pa_w
      $error("ehn_ing_req_q: PA_W must be 32 to 52");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Cycle 0: REQ handshake, parity, opcode and credit check
  // -------------------------------------------------------------------------
  wire                 ing_q_in_ready;
  wire                 ing_req_take_s0;
  wire [REQ_PAR_W-1:0] ing_req_fields_s0;
  wire                 ing_req_par_calc_s0;
  wire                 ing_req_par_err_s0;
  wire                 ing_req_opc_illegal_s0;
  wire                 ing_req_aop_illegal_s0;
  wire                 ing_req_misalign_s0;
  reg                  ing_req_has_data_s0;
  reg                  ing_req_is_put_s0;
  wire                 ing_req_crd_ok_s0;
  wire                 ing_req_crd_bad_s0;
  wire                 ing_req_err_s0;
  wire [REQ_ENT_W-1:0] ing_q_out_data;
  wire [REQ_CNT_W-1:0] ing_q_count;

  // The queue's in_ready is its registered "not full"; cfg_en_i is a register too.
  assign ccp_req_ready_o = ing_q_in_ready && cfg_en_i && !hold_i;
  assign ing_req_take_s0 = ccp_req_valid_i && ccp_req_ready_o;

  assign ing_req_fields_s0 = {
    ccp_req_opcode_i, ccp_req_txnid_i, ccp_req_addr_i, ccp_req_aop_i, ccp_req_asize_i, ccp_req_crd_i
  };

  ehn_parity #(
    .WIDTH(REQ_PAR_W)
  ) u_req_par (
    .data_i(ing_req_fields_s0),
    .par_o (ing_req_par_calc_s0)
  );

  // An injected error is applied to a request that the fence does not answer anyway.
  assign ing_req_par_err_s0 = (ing_req_par_calc_s0 != ccp_req_par_i) || (inj_par_i && !fence_i);
  // Opcodes 9 to 15 are illegal: bit 3 set with any lower bit set.
  assign ing_req_opc_illegal_s0 = ccp_req_opcode_i[3] && (ccp_req_opcode_i[2:0] != 3'd0);
  // An ATOMIC whose aop is 10 to 15 names no operation: dropped like an illegal opcode (its
  // two WR_DATA beats are discarded at the head, it is answered ERR).
  assign ing_req_aop_illegal_s0 = (ccp_req_opcode_i == REQ_ATOMIC) && (ccp_req_aop_i > AOP_UMAX);
  // An ATOMIC whose address is not aligned to its size is dropped the same way (it is never
  // executed at a rounded-down address). Both asize values name a size, so none is illegal.
  assign ing_req_misalign_s0 = (ccp_req_opcode_i == REQ_ATOMIC) &&
                               ((ccp_req_addr_i[1:0] != 2'd0) ||
                                ((ccp_req_asize_i == ASIZE_64) && ccp_req_addr_i[2]));

  // Data and class follow the received opcode, also for a dropped request (its data, if the
  // opcode names some, is discarded at the head). Illegal opcodes have no data, Get class.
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

  always @* begin
    ing_req_is_put_s0 = 1'b0;
    case (ccp_req_opcode_i)
      REQ_PUTS: ing_req_is_put_s0 = 1'b1;
      REQ_PUTE: ing_req_is_put_s0 = 1'b1;
      REQ_PUTM: ing_req_is_put_s0 = 1'b1;
      REQ_PUTO: ing_req_is_put_s0 = 1'b1;
      REQ_PUTV: ing_req_is_put_s0 = 1'b1;
      default:  ing_req_is_put_s0 = 1'b0;
    endcase
  end

  // A credit of the request's class is outstanding.
  assign ing_req_crd_ok_s0 = ing_req_is_put_s0 ? crd_avail_put_i : crd_avail_get_i;
  // crd = 1 without such a credit is illegal (only judged with good parity).
  assign ing_req_crd_bad_s0 = ccp_req_crd_i && !ing_req_crd_ok_s0 && !ing_req_par_err_s0 &&
                              !ing_req_opc_illegal_s0;
  assign ing_req_err_s0 = ing_req_par_err_s0 || ing_req_opc_illegal_s0 ||
                          ing_req_aop_illegal_s0 || ing_req_misalign_s0 || ing_req_crd_bad_s0 ||
                          fence_i;

  // A request with crd = 1 and a credit of its (received) class uses it; if the request is
  // dropped the entry counted for it is given back.
  assign crd_use_o = ing_req_take_s0 && ccp_req_crd_i && ing_req_crd_ok_s0 && !ing_req_err_s0;
  assign crd_rel_o = ing_req_take_s0 && ccp_req_crd_i && ing_req_crd_ok_s0 && ing_req_err_s0;
  assign crd_class_o = ing_req_is_put_s0;

  // A fenced request is answered ERR as a consequence of the isolation, not as a new fault.
  assign flt_parity_o = ing_req_take_s0 && ing_req_par_err_s0 && !fence_i;
  assign flt_illegal_o = ing_req_take_s0 && !ing_req_par_err_s0 && !fence_i &&
                         (ing_req_opc_illegal_s0 || ing_req_aop_illegal_s0 ||
                          ing_req_misalign_s0 || ing_req_crd_bad_s0);
  assign inj_used_o = ing_req_take_s0 && inj_par_i && !fence_i;

  // -------------------------------------------------------------------------
  // Request queue; its head is the cycle-1 input of ehn_ing_head
  // -------------------------------------------------------------------------
  ehn_fifo #(
    .WIDTH(REQ_ENT_W),
    .DEPTH(REQ_Q_DEPTH)
  ) u_req_q (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid_i(ing_req_take_s0),
    .in_ready_o(ing_q_in_ready),
    .in_data_i({
      ing_req_fields_s0[REQ_PAR_W-1:1],
      ing_req_has_data_s0,
      ing_req_is_put_s0,
      crd_use_o,
      ing_req_err_s0,
      ing_req_par_err_s0
    }),
    .out_valid_o(head_valid_o),
    .out_ready_i(head_pop_i),
    .out_data_o(ing_q_out_data),
    .count_o(ing_q_count)
  );

  assign {head_opcode_o, head_txnid_o, head_addr_o, head_aop_o, head_asize_o, head_has_data_o,
          head_is_put_o, head_crd_o, head_err_o, head_par_o} = ing_q_out_data;

  // The occupancy is not used here (ready is the queue's own registered "not full").
  wire ing_unused_count;
  assign ing_unused_count = ^ing_q_count;

endmodule
