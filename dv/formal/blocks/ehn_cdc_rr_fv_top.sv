// Top of the crossing's formal harness (read by Yosys's own reader with -formal, for the global
// clock; the harness ehn_cdc_rr_fv is read by read_slang). It passes every input to the
// harness and assumes that the two clocks never rise in the same solver step: an edge of one
// clock then sees the other domain's flops either before or after that domain's edge, and a
// level that changed since the last edge may resolve either way in the synchronizer model
// (ehn_sync_meta_fv.v); two edges at one instant are a case the ordering already covers.

module ehn_cdc_rr_fv_top #(
  parameter FREE_W = 1,
  parameter RSP_W  = 3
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

  always @* begin
    a_edges_apart : assume (!(src_clk && !f_src_clk_q && dst_clk && !f_dst_clk_q));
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
