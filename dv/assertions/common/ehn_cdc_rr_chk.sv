// ehn_cdc_rr_chk: properties of one interface of the request/response crossing ehn_cdc_rr, in
// that interface's clock domain: RESPONDER = 0 the requester's (src_*: the crossing takes
// requests and gives answers), RESPONDER = 1 the responder's (dst_*: the crossing offers
// requests and takes responses). Bound once per interface. Written from Common cells,
// ehn_cdc_rr, and Register block, The crossing. Rules that relate the two interfaces (which
// request, which answer, the resets of the other side) need both clocks and are the bench's
// scoreboard (dv/formal/blocks/ehn_cdc_rr_tb.sv).
// Concurrent SVA for Verilator --assert, without `or`, `within` or `[->N]`; the bounds are
// counters in the checker. Each failure message starts with "CHECK <property>". Checks start
// at the first rising clk that samples rst_n low and are off while rst_n is low; the tracking
// registers clear at an edge that samples rst_n low (a reset lasts at least two clk cycles).

module ehn_cdc_rr_chk #(
  parameter REQ_W     = 8,
  parameter RSP_W     = 8,
  parameter RESPONDER = 0,  // 0: requester interface, 1: responder interface
  parameter CNT_W     = 16
) (
  input wire             clk,
  input wire             rst_n,
  // Request channel: requester side into the crossing, responder side out of it
  input wire             req_valid_i,
  input wire             req_ready_i,
  input wire [REQ_W-1:0] req_data_i,
  // Response channel: requester side out of the crossing (answer), responder side into it
  input wire             rsp_valid_i,
  input wire             rsp_ready_i,
  input wire [RSP_W-1:0] rsp_data_i,
  input wire             rsp_abort_i,  // requester side: src_rsp_abort_o; responder: 0
  // Set by the environment
  input wire             req_held_i,   // requester: its producer holds valid and word
  input wire [CNT_W-1:0] ans_max_i,    // requester: answer bound in clk cycles, 0 off
  input wire [CNT_W-1:0] take_max_i    // requester: take bound in clk cycles, 0 off
);

  generate
    if (RESPONDER != 0 && RESPONDER != 1) begin : g_bad_side
      $error("ehn_cdc_rr_chk: RESPONDER must be 0 or 1");
    end
  endgenerate

  // Set at the first rising clk that samples rst_n low, never cleared. Testbench code: the
  // initial value is what keeps the checker quiet before the first reset.
  reg  chk_rst_seen_q;
  wire chk_off = !rst_n || !chk_rst_seen_q;

  initial chk_rst_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_rst_seen_q <= 1'b1;
    end
  end

  // One request at a time on each interface (Common cells, ehn_cdc_rr, Ordering and Stalls:
  // one word per round trip): chk_out_q is set by the request handshake and cleared by the
  // response handshake or this side's reset. chk_age_q counts the cycles since the take while
  // no answer is offered; chk_wait_q the cycles a request has been offered, with none
  // outstanding, and not taken.
  wire             chk_req_hs = req_valid_i && req_ready_i;
  wire             chk_rsp_hs = rsp_valid_i && rsp_ready_i;
  wire             chk_req_stall = req_valid_i && !req_ready_i;
  wire             chk_rsp_stall = rsp_valid_i && !rsp_ready_i;
  wire             chk_held_stall = req_held_i && chk_req_stall;
  wire [  RSP_W:0] chk_answer = {rsp_abort_i, rsp_data_i};
  reg              chk_out_q;
  reg  [CNT_W-1:0] chk_age_q;
  reg  [CNT_W-1:0] chk_wait_q;
  reg              chk_ans_late;
  reg              chk_take_late;

  always @(*) begin
    chk_ans_late  = (ans_max_i != {CNT_W{1'b0}}) && chk_out_q && !rsp_valid_i &&
                    (chk_age_q > ans_max_i);
    chk_take_late = (take_max_i != {CNT_W{1'b0}}) && chk_req_stall && !chk_out_q &&
                    (chk_wait_q >= take_max_i);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_out_q <= 1'b0;
    end else if (chk_req_hs) begin
      chk_out_q <= 1'b1;
    end else if (chk_rsp_hs) begin
      chk_out_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_age_q <= {CNT_W{1'b0}};
    end else if (chk_req_hs) begin
      chk_age_q <= {{(CNT_W - 1) {1'b0}}, 1'b1};
    end else if (chk_out_q && !rsp_valid_i && (chk_age_q != {CNT_W{1'b1}})) begin
      chk_age_q <= chk_age_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_wait_q <= {CNT_W{1'b0}};
    end else if (chk_req_stall && !chk_out_q) begin
      if (chk_wait_q != {CNT_W{1'b1}}) begin
        chk_wait_q <= chk_wait_q + 1'b1;
      end
    end else begin
      chk_wait_q <= {CNT_W{1'b0}};
    end
  end

  generate
    if (RESPONDER == 0) begin : g_src
      reg chk_src_known;

      always @(*) begin
        chk_src_known = !$isunknown({req_ready_i, rsp_valid_i});
        if (rsp_valid_i && $isunknown(chk_answer)) chk_src_known = 1'b0;
      end

      // Common cells, ehn_cdc_rr, Ports and Pipelining: valid/ready channels. The requester's
      // producer holds valid and the word until the take where it says so (req_held_i; the
      // register block's APB side does not hold it).
      rr_src_req_held :
      assert property (@(posedge clk) disable iff (chk_off) chk_held_stall |=> req_valid_i)
      else $error("CHECK rr_src_req_held: request valid dropped before ready");

      rr_src_req_stable :
      assert property (@(posedge clk) disable iff (chk_off) chk_held_stall |=> $stable(req_data_i))
      else $error("CHECK rr_src_req_stable: request word changed while stalled");

      // An answer stays offered, with its abort flag and word, until it is taken.
      rr_src_rsp_held :
      assert property (@(posedge clk) disable iff (chk_off) chk_rsp_stall |=> rsp_valid_i)
      else $error("CHECK rr_src_rsp_held: answer withdrawn before ready");

      rr_src_rsp_stable :
      assert property (@(posedge clk) disable iff (chk_off) chk_rsp_stall |=> $stable(chk_answer))
      else $error("CHECK rr_src_rsp_stable: answer changed while stalled");

      // Common cells, ehn_cdc_rr, Ports: src_rsp_data_o is zero with src_rsp_abort_o.
      rr_src_abort_zero :
      assert property (@(posedge clk) disable iff (chk_off)
        rsp_valid_i && rsp_abort_i |-> (rsp_data_i == {RSP_W{1'b0}}))
      else $error("CHECK rr_src_abort_zero: abort answer with data %h", rsp_data_i);

      // Ordering and Stalls: one request at a time; the next request waits until the answer
      // of the last one has been taken (Pipelining and Latency: the request falls with the
      // requester's response handshake, and the next waits for the acknowledge low).
      rr_src_one_at_a_time :
      assert property (@(posedge clk) disable iff (chk_off) chk_req_hs |-> !chk_out_q)
      else $error("CHECK rr_src_one_at_a_time: request taken while one is outstanding");

      // Each request is answered at most once: an answer only for a request taken in an
      // earlier cycle and not yet answered.
      rr_src_ans_taken :
      assert property (@(posedge clk) disable iff (chk_off) rsp_valid_i |-> chk_out_q)
      else $error("CHECK rr_src_ans_taken: answer offered with no request outstanding");

      // Each request is answered: the answer is offered within ans_max_i cycles of the take
      // (Register block, The crossing, the cycles table; the bound is the bench's, from the
      // table and its environment's delays). This side's reset drops the request. A reset of
      // the other side does not suspend the bound: while the APB side sees the core side not
      // alive, a raised request is withdrawn and answered at once (The crossing).
      rr_src_ans_bound :
      assert property (@(posedge clk) disable iff (chk_off) !chk_ans_late)
      else $error("CHECK rr_src_ans_bound: no answer %0d cycles after the take", chk_age_q);

      // A request offered while none is outstanding is taken within take_max_i cycles
      // (What each reset alone does: the first transfer after a reset waits for the crossing;
      // the cycles table: the acknowledge falls before the next request may rise).
      rr_src_take_bound :
      assert property (@(posedge clk) disable iff (chk_off) !chk_take_late)
      else $error("CHECK rr_src_take_bound: request not taken after %0d cycles", chk_wait_q);

      rr_src_known :
      assert property (@(posedge clk) disable iff (chk_off) chk_src_known)
      else $error("CHECK rr_src_known: ready, answer valid or answer unknown out of reset");
    end else begin : g_dst
      reg chk_dst_known;
      // The requester-only inputs and counters are not read on the responder side.
      /* verilator lint_off UNUSEDSIGNAL */
      wire chk_unused = ^{rsp_abort_i, req_held_i, ans_max_i, take_max_i, chk_ans_late,
                          chk_take_late, chk_held_stall, chk_answer};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(*) begin
        chk_dst_known = !$isunknown({req_valid_i, rsp_ready_i});
        if (req_valid_i && $isunknown(req_data_i)) chk_dst_known = 1'b0;
      end

      // Common cells, ehn_cdc_rr, Pipelining and Latency: dst_req_valid_o stays until
      // dst_req_ready_i, with its word.
      rr_dst_req_held :
      assert property (@(posedge clk) disable iff (chk_off) chk_req_stall |=> req_valid_i)
      else $error("CHECK rr_dst_req_held: request valid dropped before ready");

      rr_dst_req_stable :
      assert property (@(posedge clk) disable iff (chk_off) chk_req_stall |=> $stable(req_data_i))
      else $error("CHECK rr_dst_req_stable: request word changed while stalled");

      // The responder's producer holds its response and word until the take.
      rr_dst_rsp_held :
      assert property (@(posedge clk) disable iff (chk_off) chk_rsp_stall |=> rsp_valid_i)
      else $error("CHECK rr_dst_rsp_held: response valid dropped before ready");

      rr_dst_rsp_stable :
      assert property (@(posedge clk) disable iff (chk_off) chk_rsp_stall |=> $stable(rsp_data_i))
      else $error("CHECK rr_dst_rsp_stable: response word changed while stalled");

      // One request at a time: none is offered while a taken one awaits its response.
      rr_dst_one_at_a_time :
      assert property (@(posedge clk) disable iff (chk_off) req_valid_i |-> !chk_out_q)
      else $error("CHECK rr_dst_one_at_a_time: request offered while a response is awaited");

      // dst_rsp_ready_o is high while a response is awaited.
      rr_dst_rsp_ready :
      assert property (@(posedge clk) disable iff (chk_off) chk_out_q |-> rsp_ready_i)
      else $error("CHECK rr_dst_rsp_ready: response awaited and ready low");

      // The producer answers only a request it took (an environment rule).
      rr_dst_rsp_asked :
      assert property (@(posedge clk) disable iff (chk_off) rsp_valid_i |-> chk_out_q)
      else $error("CHECK rr_dst_rsp_asked: response offered with no request taken");

      rr_dst_known :
      assert property (@(posedge clk) disable iff (chk_off) chk_dst_known)
      else $error("CHECK rr_dst_known: valid, ready or request word unknown out of reset");
    end
  endgenerate

endmodule
