// Top of the crossing's formal harness (read by Yosys's own reader with -formal, for the global
// clock; the harness ehn_cdc_rr_fv is read by read_slang). It passes every input to the
// harness and assumes that the two clocks never rise in the same solver step: an edge of one
// clock then sees the other domain's flops either before or after that domain's edge, and a
// level that changed since the last edge may resolve either way in the synchronizer model
// (ehn_sync_meta_fv.v); two edges at one instant are a case the ordering already covers.
// With MIN_DST_EDGES above 0, a src_clk edge also needs that many dst_clk edges since the last
// one: 4 holds for the stated 100 MHz APB and 500 MHz core clocks whatever their phases.
// FIXED_CLK = 1 (cover tasks only) runs the stated clocks themselves: dst_clk toggles in every
// step and src_clk rises every tenth step, five dst_clk edges per src_clk cycle, from the
// fifteenth step on; a cover point reached so is reached at the stated clocks.

module ehn_cdc_rr_fv_top #(
  parameter FREE_W        = 1,
  parameter RSP_W         = 3,
  parameter MIN_DST_EDGES = 0,  // dst_clk edges between two src_clk edges at least; 0: free
  parameter FIXED_CLK     = 0   // 1: the stated clocks, fixed (cover tasks)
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

  reg f_src_clk_q = 1'b0;
  reg f_dst_clk_q = 1'b0;

  always @($global_clock) begin
    f_src_clk_q <= src_clk;
    f_dst_clk_q <= dst_clk;
  end

  reg  [2:0] f_dst_edges = 3'd0;  // dst_clk edges since the last src_clk edge (saturating)
  wire       f_src_edge;
  wire       f_dst_edge;

  assign f_src_edge = src_clk && !f_src_clk_q;
  assign f_dst_edge = dst_clk && !f_dst_clk_q;

  always @($global_clock) begin
    if (f_src_edge) begin
      f_dst_edges <= 3'd0;
    end else if (f_dst_edge && (f_dst_edges != 3'd7)) begin
      f_dst_edges <= f_dst_edges + 3'd1;
    end
  end

  reg [3:0] f_phase = 4'd0;  // solver steps modulo ten
  reg       f_started = 1'b0;  // the first ten steps have passed

  always @($global_clock) begin
    if (f_phase == 4'd9) begin
      f_phase   <= 4'd0;
      f_started <= 1'b1;
    end else begin
      f_phase <= f_phase + 4'd1;
    end
  end

  always @* begin
    if (FIXED_CLK != 0) begin
      a_fixed_dst_clk : assume (dst_clk == !f_phase[0]);
      a_fixed_src_clk : assume (src_clk == (f_started && (f_phase >= 4'd5)));
    end
    a_edges_apart : assume (!(f_src_edge && f_dst_edge));
    if (MIN_DST_EDGES > 0) begin
      a_clk_ratio : assume (!f_src_edge || (f_dst_edges >= MIN_DST_EDGES));
    end
  end

  ehn_cdc_rr_fv u_fv (
    .src_clk        (src_clk),
    .dst_clk        (dst_clk),
    .src_rst_n      (src_rst_n),
    .dst_rst_n      (dst_rst_n),
    .src_req_valid_i(src_req_valid_i),
    .mark_i         (mark_i),
    .src_req_free_i (src_req_free_i),
    .src_rsp_ready_i(src_rsp_ready_i),
    .dst_req_ready_i(dst_req_ready_i),
    .dst_rsp_valid_i(dst_rsp_valid_i),
    .dst_rsp_data_i (dst_rsp_data_i)
  );

endmodule
