// Formal harness of the request/response crossing (ehn_cdc_rr), written from the pages Common
// cells (ehn_cdc_rr; ehn_sync and ehn_rst_sync) and Register block (The crossing; What each
// reset alone does; the cycles table of The crossing). Time is the solver's global step (gclk,
// multiclock on): src_clk and dst_clk are free inputs, so their edges come in any order and at
// any rate (never two rising edges in one step, and with the stated clock ratio at least four
// dst_clk edges between two src_clk edges: ehn_cdc_rr_fv_top.sv). Each side's reset is
// asserted at any step and released only after two edges of its own clock, the requester's
// also after three responder edges (Register block, What each reset alone does, assumptions);
// both are low in the first step; SRC_RESETS and DST_RESETS below 3 limit the resets after the
// first. The producer of requests shares the requester's reset and offers none in it. The
// synchronizers are ehn_sync_meta_fv.v (a changed level resolves to the old or the new level,
// each bit on its own). One request, picked by the solver (mark_i at the requester's take),
// carries a mark bit in its word; the records follow it through both sides, so every request
// is covered in some trace. Events of one clock are checked from flops of that clock (a take
// or an answer happens at the edge, from the values just before it); every property is an
// immediate assertion or a clocked assertion of one expression on gclk. LIVE = 1 (no reset
// after the first, stated ratio, a responder with the register block's timing) adds the
// latency bounds of the cycles table. The model is zero-delay: a flop read raw across the
// domains (the words) is never seen in its setup window (Test plan, Formal proofs of control
// blocks).

module ehn_cdc_rr_fv #(
  parameter FREE_W     = 1,
  parameter RSP_W      = 3,
  parameter SRC_RESETS = 3,  // requester resets after the first one; 3: any number
  parameter DST_RESETS = 3,  // responder resets after the first one; 3: any number
  parameter LIVE       = 0   // 1: latency bounds (no reset after the first, stated ratio)
) (
  input wire              src_clk,
  input wire              dst_clk,
  input wire              src_rst_n,
  input wire              dst_rst_n,
  input wire              src_req_valid_i,
  input wire              mark_i,
  input wire [FREE_W-1:0] src_req_free_i,
  input wire              src_rsp_ready_i,
  input wire              dst_req_ready_i,
  input wire              dst_rsp_valid_i,
  input wire [ RSP_W-1:0] dst_rsp_data_i
);

  localparam REQ_W = FREE_W + 1;  // {mark, free bits}
  // Cycles table of Register block, The crossing, at the stated clocks (four or more dst_clk
  // edges per src_clk cycle): the request level rises at the take; 2 to 3 core edges to the
  // core side, take, decode and offer in 3 core cycles (so the acknowledge is high within two
  // APB edges after the take); then 3 to 4 APB edges to src_rsp_valid_o.
  localparam LIVE_ANS_EDGES = 5;  // src_clk edges from the take to src_rsp_valid_o, at most
  // Request low, then acknowledge low: 2 to 3 core edges (within the next APB cycle) and 2 to
  // 3 APB edges before the next request may rise.
  localparam LIVE_TAKE_EDGES = 3;  // src_clk edges from an answer to the next take, at most

  (* gclk *)reg              gclk;  // the solver's step: clocks the assertions

  wire             src_req_ready_o;
  wire [REQ_W-1:0] src_req_data_i;
  wire             src_rsp_valid_o;
  wire [RSP_W-1:0] src_rsp_data_o;
  wire             src_rsp_abort_o;
  wire             dst_req_valid_o;
  wire [REQ_W-1:0] dst_req_data_o;
  wire             dst_rsp_ready_o;

  ehn_cdc_rr #(
    .REQ_W(REQ_W),
    .RSP_W(RSP_W)
  ) u_dut (
    .src_clk        (src_clk),
    .src_rst_n      (src_rst_n),
    .src_req_valid_i(src_req_valid_i),
    .src_req_ready_o(src_req_ready_o),
    .src_req_data_i (src_req_data_i),
    .src_rsp_valid_o(src_rsp_valid_o),
    .src_rsp_ready_i(src_rsp_ready_i),
    .src_rsp_data_o (src_rsp_data_o),
    .src_rsp_abort_o(src_rsp_abort_o),
    .dst_clk        (dst_clk),
    .dst_rst_n      (dst_rst_n),
    .dst_req_valid_o(dst_req_valid_o),
    .dst_req_ready_i(dst_req_ready_i),
    .dst_req_data_o (dst_req_data_o),
    .dst_rsp_valid_i(dst_rsp_valid_i),
    .dst_rsp_ready_o(dst_rsp_ready_o),
    .dst_rsp_data_i (dst_rsp_data_i)
  );

  // -------------------------------------------------------------------------
  // Reset lengths (Register block, What each reset alone does: each reset lasts at least two
  // cycles of its own clock, an APB reset at least three core-clock cycles, no assumption on
  // the core reset's length in APB cycles)
  // -------------------------------------------------------------------------
  // f_*_in_rst is set by the reset and cleared by the first edge of its clock after the
  // release; the counts are the edges of each clock seen with the reset low in that time.
  reg       f_src_in_rst = 1'b1;
  reg       f_dst_in_rst = 1'b1;
  reg [1:0] f_src_rst_ss = 2'd0;  // src_clk edges with src_rst_n low (saturating)
  reg [1:0] f_src_rst_ds = 2'd0;  // dst_clk edges with src_rst_n low
  reg [1:0] f_dst_rst_ds = 2'd0;  // dst_clk edges with dst_rst_n low
  reg       h_s_epoch = 1'b0;  // toggles at the first src_clk edge after each APB reset
  reg       h_d_epoch = 1'b0;  // h_s_epoch at the last dst_clk edge

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      f_src_in_rst <= 1'b1;
    end else begin
      f_src_in_rst <= 1'b0;
    end
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      f_dst_in_rst <= 1'b1;
    end else begin
      f_dst_in_rst <= 1'b0;
    end
  end

  always @(posedge src_clk) begin
    if (src_rst_n) begin
      f_src_rst_ss <= 2'd0;
    end else if (f_src_rst_ss != 2'd3) begin
      f_src_rst_ss <= f_src_rst_ss + 2'd1;
    end
  end

  always @(posedge dst_clk) begin
    if (!src_rst_n) begin
      // a new APB reset (the requester left the last one since this count's last edge)
      if (h_d_epoch != h_s_epoch) begin
        f_src_rst_ds <= 2'd1;
      end else if (f_src_rst_ds != 2'd3) begin
        f_src_rst_ds <= f_src_rst_ds + 2'd1;
      end
    end else if (!f_src_in_rst) begin
      f_src_rst_ds <= 2'd0;
    end
    if (dst_rst_n) begin
      f_dst_rst_ds <= 2'd0;
    end else if (f_dst_rst_ds != 2'd3) begin
      f_dst_rst_ds <= f_dst_rst_ds + 2'd1;
    end
  end

  // Resets after the first one, counted at the first edge of its own clock of each (every reset
  // spans at least two); a limit of 3 is no limit.
  reg       f_src_rst_n_q = 1'b0;  // src_rst_n at the last src_clk edge
  reg       f_dst_rst_n_q = 1'b0;  // dst_rst_n at the last dst_clk edge
  reg [1:0] f_src_rst_cnt = 2'd0;
  reg [1:0] f_dst_rst_cnt = 2'd0;

  always @(posedge src_clk) begin
    f_src_rst_n_q <= src_rst_n;
    if (!src_rst_n && f_src_rst_n_q && (f_src_rst_cnt != 2'd3)) begin
      f_src_rst_cnt <= f_src_rst_cnt + 2'd1;
    end
  end

  always @(posedge dst_clk) begin
    f_dst_rst_n_q <= dst_rst_n;
    if (!dst_rst_n && f_dst_rst_n_q && (f_dst_rst_cnt != 2'd3)) begin
      f_dst_rst_cnt <= f_dst_rst_cnt + 2'd1;
    end
  end

  always @* begin
    if (SRC_RESETS < 3) begin
      a_src_rst_count : assume (src_rst_n || !f_src_rst_n_q || (f_src_rst_cnt < SRC_RESETS));
    end
    if (DST_RESETS < 3) begin
      a_dst_rst_count : assume (dst_rst_n || !f_dst_rst_n_q || (f_dst_rst_cnt < DST_RESETS));
    end
  end

  // Both resets are low in the first step (f_*_in_rst start high, the counts at 0); a reset is
  // released only after its edges. Immediate assumptions: they hold in every step.
  always @* begin
    a_src_rst_len :
    assume (!src_rst_n || !f_src_in_rst || ((f_src_rst_ss >= 2'd2) && (f_src_rst_ds == 2'd3)));
    a_dst_rst_len : assume (!dst_rst_n || !f_dst_in_rst || (f_dst_rst_ds >= 2'd2));
    a_src_idle_rst : assume (src_rst_n || !src_req_valid_i);
  end

  // Responder-side records, declared here as the requester side reads them
  reg              h_dcur_marked = 1'b0;  // the responder's current request is the marked one
  reg  [      1:0] h_mk_takes = 2'd0;  // responder takes of the marked request (saturating)
  reg              h_rsp_done = 1'b0;  // the responder answered the marked request
  reg  [RSP_W-1:0] h_rsp_word;  // its answer word
  reg              h_rst_after = 1'b1;  // a responder reset since that answer (or no answer yet)
  reg              h_drst_fl = 1'b1;  // a responder reset since the marked request was raised
  reg              h_drst_ans = 1'b1;  // a responder reset since the responder's last answer

  // -------------------------------------------------------------------------
  // Requester-side records (src_clk)
  // -------------------------------------------------------------------------
  reg              h_mark_used = 1'b0;  // the marked request has been taken
  reg              h_cur_marked = 1'b0;  // the requester's current request is the marked one
  reg  [REQ_W-1:0] h_src_word;  // the word of the requester's last take
  reg              h_need = 1'b0;  // a request taken, not answered, no requester reset since
  reg              h_vld_q = 1'b0;  // src_rsp_valid_o before the last src_clk edge
  reg              h_rst_prev = 1'b1;  // h_rst_after as sampled at the last src_clk edge
  reg              h_due = 1'b0;  // no responder reset since the marked answer, up to the edge
                                  // before the last one
  reg              h_hold_q = 1'b0;  // an answer stalled at the last src_clk edge
  reg  [  RSP_W:0] h_hold_w;  // its {abort, data}
  wire             h_mark_bit;
  wire             h_src_take;
  wire             h_src_done;

  assign h_mark_bit     = mark_i && !h_mark_used;
  assign src_req_data_i = {h_mark_bit, src_req_free_i};
  assign h_src_take     = src_rst_n && src_req_valid_i && src_req_ready_o;
  assign h_src_done     = src_rst_n && src_rsp_valid_o && src_rsp_ready_i;

  always @(posedge src_clk) begin
    if (h_src_take) begin
      h_mark_used  <= h_mark_used || h_mark_bit;
      h_cur_marked <= h_mark_bit;
      h_src_word   <= src_req_data_i;
    end
    h_vld_q    <= src_rsp_valid_o;
    h_rst_prev <= h_rst_after;
    h_due      <= !h_rst_prev;
    h_hold_w   <= {src_rsp_abort_o, src_rsp_data_o};
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      h_need   <= 1'b0;
      h_hold_q <= 1'b0;
    end else begin
      if (h_src_take) begin
        h_need <= 1'b1;
      end else if (h_src_done) begin
        h_need <= 1'b0;
      end
      h_hold_q <= src_rsp_valid_o && !src_rsp_ready_i;
    end
  end

  // -------------------------------------------------------------------------
  // Responder-side records (dst_clk)
  // -------------------------------------------------------------------------
  reg  h_dbusy = 1'b0;  // the responder took a request and has not answered it
  reg  h_err_word_q = 1'b0;  // the last dst_clk edge took another word than the requester's
  reg  h_err_crst_q = 1'b0;  // the last edge took the marked request after a responder reset
  wire h_dst_take;
  wire h_dst_ans;
  wire h_dst_mark;

  assign h_dst_take = dst_rst_n && dst_req_valid_o && dst_req_ready_i;
  assign h_dst_ans  = dst_rst_n && dst_rsp_valid_i && dst_rsp_ready_o;
  assign h_dst_mark = dst_req_data_o[REQ_W-1];

  always @(posedge dst_clk) begin
    if (h_dst_take && h_dst_mark && (h_mk_takes != 2'd3)) begin
      h_mk_takes <= h_mk_takes + 2'd1;
    end
    if (h_dst_ans && h_dcur_marked) begin
      h_rsp_done <= 1'b1;
      h_rsp_word <= dst_rsp_data_i;
    end
    h_err_word_q <= h_dst_take && (dst_req_data_o != h_src_word);
    h_err_crst_q <= h_dst_take && h_dst_mark && h_drst_fl;
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      h_dcur_marked <= 1'b0;
      h_rst_after   <= 1'b1;
      h_drst_fl     <= 1'b1;
      h_drst_ans    <= 1'b1;
      h_dbusy       <= 1'b0;
    end else begin
      if (h_dst_take) begin
        h_dcur_marked <= h_dst_mark;
      end
      if (h_dst_ans && h_dcur_marked) begin
        h_rst_after <= 1'b0;
      end
      if (!h_mark_used) begin
        h_drst_fl <= 1'b0;
      end
      if (h_dst_ans) begin
        h_drst_ans <= 1'b0;
      end
      if (h_dst_take) begin
        h_dbusy <= 1'b1;
      end else if (h_dst_ans) begin
        h_dbusy <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Takes around an APB reset (records of both clocks; a flop reads the other clock's
  // records as they were just before its edge, as the crossing's flops do)
  // -------------------------------------------------------------------------
  reg        h_s_fl = 1'b0;  // a request raised and not answered (held through an APB reset)
  reg  [1:0] h_d_cnt = 2'd3;  // dst_clk edges after the last APB reset's assertion (saturating)
  reg        h_d_vld_q = 1'b0;  // dst_req_valid_o at the last dst_clk edge
  reg        h_d_allow_q = 1'b0;  // an offer rising at the last dst_clk edge was allowed
  reg        h_d_ofr_ok = 1'b0;  // the responder's current offer rose while allowed
  reg        h_err_raised_q = 1'b0;  // the last dst_clk edge took a request not allowed
  wire [2:0] h_d_nth;  // this dst_clk edge's place after the last APB reset's assertion
  wire       h_d_allow;  // an offer rising at this dst_clk edge is allowed
  wire       h_d_ofr_ok_now;  // the offer on at this dst_clk edge rose while allowed

  always @(posedge src_clk) begin
    if (src_rst_n) begin
      if (f_src_in_rst) begin
        h_s_epoch <= !h_s_epoch;
        h_s_fl    <= h_src_take;
      end else if (h_src_take) begin
        h_s_fl <= 1'b1;
      end else if (h_src_done) begin
        h_s_fl <= 1'b0;
      end
    end
  end

  assign h_d_nth        = (h_d_epoch != h_s_epoch) ? 3'd1 : ({1'b0, h_d_cnt} + 3'd1);
  // A raised request, or the one lost to the APB reset at one of the first three dst_clk
  // edges after its assertion.
  assign h_d_allow      = h_need || (!src_rst_n && h_s_fl && (h_d_nth <= 3'd3));
  assign h_d_ofr_ok_now = (dst_req_valid_o && !h_d_vld_q) ? h_d_allow_q : h_d_ofr_ok;

  always @(posedge dst_clk) begin
    h_d_epoch <= h_s_epoch;
    if (src_rst_n) begin
      h_d_cnt <= 2'd0;
    end else if (h_d_nth >= 3'd3) begin
      h_d_cnt <= 2'd3;
    end else begin
      h_d_cnt <= h_d_nth[1:0];
    end
    h_d_vld_q      <= dst_req_valid_o;
    h_d_allow_q    <= h_d_allow;
    h_d_ofr_ok     <= h_d_ofr_ok_now;
    h_err_raised_q <= h_dst_take && !h_need && !h_d_ofr_ok_now;
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------
  wire p_zero;
  wire p_whole;
  wire p_rise;

  assign p_zero  = (src_rsp_data_o == {RSP_W{1'b0}});
  assign p_whole = h_rsp_done && (src_rsp_data_o == h_rsp_word);
  assign p_rise  = src_rsp_valid_o && !h_vld_q && h_cur_marked;

  // Common cells, ehn_cdc_rr, Ordering and Stalls: a request is taken by the responder at most
  // once (Register block, The crossing: each rising request is executed at most once).
  p_req_taken_once :
  assert property (@(posedge gclk) (h_mk_takes < 2'd2));
  // Register block, The crossing (the core side takes the word the APB side holds) and What
  // each reset alone does, APB reset rows (APB idle: nothing is executed; access raised: a
  // request whose level is still in the core side's synchronizer when the APB reset is
  // asserted may still be taken, up to the third core edge after the assertion, and is then
  // completed once; otherwise it is never taken). The responder takes only a request the
  // requester took and has neither had answered nor lost to its own reset, or the request
  // lost to the last APB reset (raised and not answered at its assertion) whose offer rose at
  // one of the first three dst_clk edges after the assertion, not taken before it (an offer
  // is held until taken; the core side of the register block takes it at once).
  p_req_take_raised :
  assert property (@(posedge gclk) (!h_err_raised_q));
  // Register block, The crossing: the word the responder takes is the word of the requester's
  // request (the words do not change while the other side may read them).
  p_req_take_word :
  assert property (@(posedge gclk) (!h_err_word_q));
  // Register block, What each reset alone does, Core reset, access raised: it is not executed
  // after the reset (The crossing: a request raised in the cycles around a core reset is
  // answered by the abort or withdrawn, and the core side never takes it).
  p_req_no_take_after_core_rst :
  assert property (@(posedge gclk) (!h_err_crst_q));
  // Common cells, ehn_cdc_rr, Pipelining and Latency: dst_rsp_ready_o is high while a response
  // is awaited (only then).
  p_rsp_ready_awaited :
  assert property (@(posedge gclk) (!dst_rsp_ready_o || h_dbusy));
  // Common cells, ehn_cdc_rr, Ordering and Stalls: one word per round trip, so an answer is
  // offered only for a request taken and not yet answered (each request is answered once).
  p_ans_once :
  assert property (@(posedge gclk) (!src_rsp_valid_o || h_need));
  // Common cells, ehn_cdc_rr, Pipelining and Latency: src_rsp_valid_o stays until
  // src_rsp_ready_i (Common cells: valid and payload are held until ready).
  p_ans_held :
  assert property (@(posedge gclk) (!h_hold_q || (src_rsp_valid_o &&
                                                  ({src_rsp_abort_o, src_rsp_data_o} ==
                                                   h_hold_w))));
  // Common cells, ehn_cdc_rr, Ports: with src_rsp_abort_o, src_rsp_data_o is zero (Register
  // block, What each reset alone does: PSLVERR with PRDATA 0).
  p_abort_zero :
  assert property (@(posedge gclk) (!(src_rsp_valid_o && src_rsp_abort_o) || p_zero));
  // Common cells, ehn_cdc_rr, Ports: an abort is an answer without the other side (the
  // responder was in reset, or is not alive since); Register block, What each reset alone
  // does: PSLVERR comes only in the core reset rows. So an abort needs a responder reset since
  // the responder's last answer.
  p_abort_after_core_rst :
  assert property (@(posedge gclk) (!(src_rsp_valid_o && src_rsp_abort_o) || h_drst_ans));
  // Common cells, ehn_cdc_rr: a real response is taken whole; Register block, What each reset
  // alone does: no later transfer is answered with an earlier access's response, every later
  // access reads the right word. A real answer of the marked request carries the whole word
  // the responder answered to it.
  p_real_ans_whole :
  assert property (@(posedge gclk) (!(src_rsp_valid_o && !src_rsp_abort_o && h_cur_marked) ||
                                    p_whole));
  // Register block, The crossing (the answer is decided from APB-domain flops only) and What
  // each reset alone does, Core reset, access raised, the one exception: an answer that rises
  // at an edge, for a request the responder answered with no responder reset up to the edge
  // before, is that response whole (a later core reset does not decide it).
  p_ans_decided_apb_side :
  assert property (@(posedge gclk) (!(p_rise && h_due) || (!src_rsp_abort_o && p_whole)));

  // Latency bounds, LIVE = 1 only (Register block, The crossing, cycles table).
  reg [2:0] h_wait = 3'd0;  // src_clk edges since the take without an answer (saturating)
  reg [2:0] h_gap = 3'd0;  // src_clk edges since an answer without a take (saturating)
  reg       h_gap_on = 1'b0;  // a real answer was taken and no request since
  reg       h_dwait = 1'b0;  // a dst_clk edge passed with the response awaited and not offered

  always @(posedge src_clk) begin
    if (h_src_take) begin
      h_wait <= 3'd0;
    end else if (h_need && !src_rsp_valid_o && (h_wait != 3'd7)) begin
      h_wait <= h_wait + 3'd1;
    end
    if (h_src_take) begin
      h_gap_on <= 1'b0;
    end else if (h_src_done && !src_rsp_abort_o) begin
      h_gap_on <= 1'b1;
    end
    if (h_src_done) begin
      h_gap <= 3'd0;
    end else if (h_gap_on && (h_gap != 3'd7)) begin
      h_gap <= h_gap + 3'd1;
    end
  end

  always @(posedge dst_clk) begin
    if (h_dst_take) begin
      h_dwait <= 1'b0;
    end else if (dst_rsp_ready_o && !dst_rsp_valid_i) begin
      h_dwait <= 1'b1;
    end
  end

  always @* begin
    if (LIVE != 0) begin
      // The register block's APB side: a transfer waits in its setup, and the response is
      // taken in the cycle it is offered (PREADY). Its core side: takes a request at once,
      // decodes and offers the response in the two core cycles after the take.
      a_live_src_offer : assume (!src_rst_n || src_req_valid_i);
      a_live_src_take : assume (src_rsp_ready_i);
      a_live_dst_take : assume (dst_req_ready_i);
      a_live_dst_answer : assume (!(dst_rsp_ready_o && h_dwait) || dst_rsp_valid_i);
    end
  end

  generate
    if (LIVE != 0) begin : g_live
      // Register block, The crossing, cycles table: src_rsp_valid_o within LIVE_ANS_EDGES
      // src_clk edges of the take.
      p_live_ans_bound :
      assert property (@(posedge gclk) (!(h_need && !src_rsp_valid_o &&
                                          (h_wait >= LIVE_ANS_EDGES))));
      // Register block, The crossing, cycles table (the normal handshake): the next request
      // rises within LIVE_TAKE_EDGES src_clk edges of a real answer.
      p_live_take_bound :
      assert property (@(posedge gclk) (!(h_gap_on && (h_gap >= LIVE_TAKE_EDGES))));
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Cover points, one per row of Register block, What each reset alone does, and of the
  // normal handshake (records on gclk: the reset's step and the state the step before it)
  // -------------------------------------------------------------------------
  reg  g_srst_n_q = 1'b0;  // src_rst_n one step before (the first reset is not counted)
  reg  g_drst_n_q = 1'b0;  // dst_rst_n one step before
  reg  g_need_q = 1'b0;  // h_need one step before
  reg  g_apb_idle = 1'b0;  // an APB reset with no request, before the marked one
  reg  g_apb_untaken = 1'b0;  // an APB reset with the marked request raised, not taken
  reg  g_apb_taken = 1'b0;  // an APB reset with the marked request taken, not answered
  reg  g_core_idle = 1'b0;  // a core reset with no request, before the marked one
  reg  g_core_raised = 1'b0;  // a core reset with the marked request raised, not taken
  reg  g_core_answered = 1'b0;  // a core reset with the marked request answered by the core
                                // side and its answer not yet taken
  wire g_srst_fall;
  wire g_drst_fall;

  assign g_srst_fall = !src_rst_n && g_srst_n_q;
  assign g_drst_fall = !dst_rst_n && g_drst_n_q;

  always @(posedge gclk) begin
    g_srst_n_q <= src_rst_n;
    g_drst_n_q <= dst_rst_n;
    g_need_q   <= h_need;
    if (g_srst_fall && !g_need_q && !h_mark_used) begin
      g_apb_idle <= 1'b1;
    end
    if (g_srst_fall && g_need_q && h_cur_marked && (h_mk_takes == 2'd0)) begin
      g_apb_untaken <= 1'b1;
    end
    if (g_srst_fall && g_need_q && h_cur_marked && (h_mk_takes == 2'd1) && !h_rsp_done) begin
      g_apb_taken <= 1'b1;
    end
    if (g_drst_fall && !h_need && !h_mark_used) begin
      g_core_idle <= 1'b1;
    end
    if (g_drst_fall && h_need && h_cur_marked && (h_mk_takes == 2'd0)) begin
      g_core_raised <= 1'b1;
    end
    if (g_drst_fall && h_need && h_cur_marked && h_rsp_done && !src_rsp_valid_o) begin
      g_core_answered <= 1'b1;
    end
  end

  wire c_real;  // the marked request answered with a real answer
  wire c_abort;  // the marked request answered with an abort

  assign c_real  = src_rsp_valid_o && !src_rsp_abort_o && h_cur_marked;
  assign c_abort = src_rsp_valid_o && src_rsp_abort_o && h_cur_marked;

  // The normal handshake: a real answer with no reset since the request.
  c_normal_real :
  cover property (@(posedge gclk) (c_real && !h_drst_fl));
  // APB reset, APB idle: a later transfer completes normally.
  c_apb_idle_real :
  cover property (@(posedge gclk) (c_real && g_apb_idle));
  // APB reset, access raised, not taken: a later transfer completes normally.
  c_apb_untaken_next_real :
  cover property (@(posedge gclk) (g_apb_untaken && src_rsp_valid_o && !src_rsp_abort_o &&
                                   !h_cur_marked));
  // APB reset, access raised and taken: the core side completes it.
  c_apb_taken_done :
  cover property (@(posedge gclk) (g_apb_taken && h_rsp_done));
  // Core reset, APB idle: a later transfer answered PSLVERR, or completing normally.
  c_core_idle_abort :
  cover property (@(posedge gclk) (c_abort && g_core_idle && (h_mk_takes == 2'd0)));
  c_core_idle_real :
  cover property (@(posedge gclk) (c_real && g_core_idle));
  // Core reset, access raised, not taken: answered PSLVERR.
  c_core_raised_abort :
  cover property (@(posedge gclk) (c_abort && g_core_raised && (h_mk_takes == 2'd0)));
  // Core reset, access executed and answered: refused, or (the exception) answered whole.
  c_core_answered_abort :
  cover property (@(posedge gclk) (c_abort && g_core_answered));
  c_core_answered_real :
  cover property (@(posedge gclk) (c_real && g_core_answered));
  // The exception at its edge: a core reset after the APB side's edge before the answer rose.
  c_decided_before_rst :
  cover property (@(posedge gclk) (p_rise && h_due && h_rst_after));

endmodule
