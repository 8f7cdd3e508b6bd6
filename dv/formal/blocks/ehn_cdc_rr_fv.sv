// Formal harness of the request/response crossing (ehn_cdc_rr), from doc/units/common.rst,
// ehn_cdc_rr, and doc/units/register_block.rst, The crossing and What each reset alone does.
// Time is the solver's global step (gclk, multiclock on): src_clk and dst_clk are free inputs,
// so their edges come in any order and at any rate (never in one step: ehn_cdc_rr_fv_top.sv);
// each side's reset is asserted at any step (SRC_RESETS, DST_RESETS below 3 limit the resets
// after the first) and released after at least two edges of its own clock (the requester's
// also after three responder edges), the page's assumptions; both are low in the first step.
// The synchronizers are ehn_sync_meta_fv.v (a changed bit resolves to the old or the new level).
// Inputs are free, except that no request is offered while the requester is in reset (its
// producer shares that reset). One request, picked by the solver (mark_i at its take), carries
// a mark bit in its word; the responder-side records follow that request, so every request is
// covered in some trace and no tag wraps. Properties, each a clocked assertion of one expression
// on gclk with cover points below:
//  p_ans_word    an answer on src_rsp_* is an abort with zero data, or (for the marked request)
//                the whole word the responder answered to it;
//  p_take_once   the marked request is taken by the responder at most once;
//  p_ans_once    an answer is offered only for a request taken and not yet answered;
//  p_rst_ans     after a responder reset since the marked request was raised, its answer is
//                an abort with zero data or the responder's whole word;
//  p_src_decides a responder reset after the requester's previous edge does not decide the
//                answer taken at this edge: an answered marked request whose responder saw no
//                reset up to that edge is taken as its response word, not refused.
// A zero-delay model: a flop read raw across the domains resolves at once; see
// doc/test_plan.rst, Formal proofs of control blocks.

module ehn_cdc_rr_fv #(
  parameter FREE_W     = 1,
  parameter RSP_W      = 3,
  parameter SRC_RESETS = 3,  // requester resets after the first one; 3: any number
  parameter DST_RESETS = 3   // responder resets after the first one; 3: any number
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
  // Reset lengths (flops of the two clocks; no flop of the global step is needed)
  // -------------------------------------------------------------------------
  // f_*_in_rst is set by the reset and cleared by the first edge of its clock after the
  // release; the counts are the edges of each clock seen with the reset low in that time.
  reg       f_src_in_rst = 1'b1;
  reg       f_dst_in_rst = 1'b1;
  reg [1:0] f_src_rst_ss = 2'd0;  // src_clk edges with src_rst_n low (saturating)
  reg [1:0] f_src_rst_ds = 2'd0;  // dst_clk edges with src_rst_n low
  reg [1:0] f_dst_rst_ds = 2'd0;  // dst_clk edges with dst_rst_n low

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
      if (f_src_rst_ds != 2'd3) begin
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

  // Responder-side records, declared here as the requester side samples h_rst_after
  reg h_dcur_marked = 1'b0;  // the responder's current request is the marked one
  reg [1:0] h_mk_takes = 2'd0;  // takes of the marked request (saturating)
  reg h_rsp_done = 1'b0;  // the responder answered the marked request
  reg [RSP_W-1:0] h_rsp_word;  // its answer word
  reg h_rst_after = 1'b1;  // a responder reset since that answer (or none yet)
  reg h_drst_fl = 1'b1;  // a responder reset since the marked request was raised

  // -------------------------------------------------------------------------
  // Requester-side records (src_clk)
  // -------------------------------------------------------------------------
  reg h_mark_used = 1'b0;  // the marked request has been taken
  reg h_cur_marked = 1'b0;  // the requester's current request is the marked one
  reg h_need = 1'b0;  // a request taken and not yet answered
  reg h_vld_q = 1'b0;  // src_rsp_valid_o before the last src_clk edge
  reg h_rst_prev = 1'b1;  // h_rst_after as sampled at the last src_clk edge
  reg h_due = 1'b0;  // no responder reset since the marked answer, up to the edge before
  wire h_mark_bit;
  wire h_src_take;
  wire h_src_done;

  assign h_mark_bit     = mark_i && !h_mark_used;
  assign src_req_data_i = {h_mark_bit, src_req_free_i};
  assign h_src_take     = src_rst_n && src_req_valid_i && src_req_ready_o;
  assign h_src_done     = src_rst_n && src_rsp_valid_o && src_rsp_ready_i;

  always @(posedge src_clk) begin
    if (h_src_take) begin
      h_mark_used  <= h_mark_used || h_mark_bit;
      h_cur_marked <= h_mark_bit;
    end
    h_vld_q    <= src_rsp_valid_o;
    h_rst_prev <= h_rst_after;
    h_due      <= !h_rst_prev;
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      h_need <= 1'b0;
    end else if (h_src_take) begin
      h_need <= 1'b1;
    end else if (h_src_done) begin
      h_need <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Responder-side records (dst_clk)
  // -------------------------------------------------------------------------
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
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      h_dcur_marked <= 1'b0;
      h_rst_after   <= 1'b1;
      h_drst_fl     <= 1'b1;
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
    end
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

  p_ans_word :
  assert property (@(posedge gclk) (!src_rsp_valid_o ||
                                    (src_rsp_abort_o ? p_zero : (!h_cur_marked || p_whole))));
  p_take_once :
  assert property (@(posedge gclk) (h_mk_takes < 2'd2));
  p_ans_once :
  assert property (@(posedge gclk) (!src_rsp_valid_o || h_need));
  p_rst_ans :
  assert property (@(posedge gclk) (!(src_rsp_valid_o && h_cur_marked && h_drst_fl) ||
                                    (src_rsp_abort_o ? p_zero : p_whole)));
  p_src_decides :
  assert property (@(posedge gclk) (!(p_rise && h_due) || (!src_rsp_abort_o && p_whole)));

  c_ans_real :
  cover property (@(posedge gclk) (src_rsp_valid_o && h_cur_marked && !src_rsp_abort_o));
  c_ans_refused :
  cover property (@(posedge gclk) (src_rsp_valid_o && h_cur_marked &&
                                                   src_rsp_abort_o && (h_mk_takes == 2'd1)));
  c_ans_at_once :
  cover property (@(posedge gclk) (src_rsp_valid_o && src_rsp_abort_o &&
                                                   h_cur_marked && (h_mk_takes == 2'd0)));
  c_rst_real :
  cover property (@(posedge gclk) (src_rsp_valid_o && h_cur_marked && h_drst_fl &&
                                                !src_rsp_abort_o));
  c_rst_refused :
  cover property (@(posedge gclk) (src_rsp_valid_o && h_cur_marked &&
                                                   h_drst_fl && src_rsp_abort_o &&
                                                   (h_mk_takes == 2'd1)));
  c_src_decides :
  cover property (@(posedge gclk) (p_rise && h_due && h_rst_after));

endmodule
