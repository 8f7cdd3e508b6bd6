// ehn_common_bind.sv: attaches the interface checkers to every instance of the common cells,
// by module type. Parameters in the bind statements are those of the bound instance.
// Channels checked on both sides: the input side checks the producer that drives the cell,
// the output side checks the cell itself.

// Queues and register stages: both channels, and the FIFO's occupancy and one-hot pointers.
bind ehn_fifo ehn_hs_chk #(
  .WIDTH(WIDTH)
) u_in_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(in_valid_i),
  .ready_i(in_ready_o),
  .data_i (in_data_i)
);

bind ehn_fifo ehn_hs_chk #(
  .WIDTH(WIDTH)
) u_out_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(out_valid_o),
  .ready_i(out_ready_i),
  .data_i (out_data_o)
);

bind ehn_fifo ehn_fifo_chk #(
  .DEPTH(DEPTH),
  .CNT_W(CNT_W)
) u_fifo_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .in_valid_i (in_valid_i),
  .in_ready_i (in_ready_o),
  .out_valid_i(out_valid_o),
  .out_ready_i(out_ready_i),
  .count_i    (count_o)
);

bind ehn_fifo ehn_onehot_chk #(
  .N         (DEPTH),
  .ALLOW_ZERO(0),
  .CLOCKED   (1)
) u_wr_ptr_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .vec_i(fifo_wr_ptr_q)
);

bind ehn_fifo ehn_onehot_chk #(
  .N         (DEPTH),
  .ALLOW_ZERO(0),
  .CLOCKED   (1)
) u_rd_ptr_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .vec_i(fifo_rd_ptr_q)
);

bind ehn_pipe_reg ehn_hs_chk #(
  .WIDTH(WIDTH)
) u_in_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(in_valid_i),
  .ready_i(in_ready_o),
  .data_i (in_data_i)
);

bind ehn_pipe_reg ehn_hs_chk #(
  .WIDTH(WIDTH)
) u_out_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(out_valid_o),
  .ready_i(out_ready_i),
  .data_i (out_data_o)
);

bind ehn_skid ehn_hs_chk #(
  .WIDTH(WIDTH)
) u_in_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(in_valid_i),
  .ready_i(in_ready_o),
  .data_i (in_data_i)
);

bind ehn_skid ehn_hs_chk #(
  .WIDTH(WIDTH)
) u_out_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(out_valid_o),
  .ready_i(out_ready_i),
  .data_i (out_data_o)
);

// Clock-domain crossing: each channel in its own clock domain.
bind ehn_cdc_hs ehn_hs_chk #(
  .WIDTH(WIDTH)
) u_src_hs_chk (
  .clk    (src_clk),
  .rst_n  (src_rst_n),
  .valid_i(src_valid_i),
  .ready_i(src_ready_o),
  .data_i (src_data_i)
);

bind ehn_cdc_hs ehn_hs_chk #(
  .WIDTH(WIDTH)
) u_dst_hs_chk (
  .clk    (dst_clk),
  .rst_n  (dst_rst_n),
  .valid_i(dst_valid_o),
  .ready_i(dst_ready_i),
  .data_i (dst_data_o)
);

// Request/response crossing: the response channel on the requester side and both channels
// on the responder side. The requester's request input is not a held valid/ready channel in
// the register block (PSEL stays high after the take, until PREADY), so it is not bound.
bind ehn_cdc_rr ehn_hs_chk #(
  .WIDTH(RSP_W + 1)
) u_src_rsp_chk (
  .clk    (src_clk),
  .rst_n  (src_rst_n),
  .valid_i(src_rsp_valid_o),
  .ready_i(src_rsp_ready_i),
  .data_i ({src_rsp_abort_o, src_rsp_data_o})
);

bind ehn_cdc_rr ehn_hs_chk #(
  .WIDTH(REQ_W)
) u_dst_req_chk (
  .clk    (dst_clk),
  .rst_n  (dst_rst_n),
  .valid_i(dst_req_valid_o),
  .ready_i(dst_req_ready_i),
  .data_i (dst_req_data_o)
);

bind ehn_cdc_rr ehn_hs_chk #(
  .WIDTH(RSP_W)
) u_dst_rsp_chk (
  .clk    (dst_clk),
  .rst_n  (dst_rst_n),
  .valid_i(dst_rsp_valid_i),
  .ready_i(dst_rsp_ready_o),
  .data_i (dst_rsp_data_i)
);

// Arbiters: grant properties; the weighted arbiter's turn holder is one-hot or zero.
bind ehn_rr_arb ehn_arb_chk #(
  .N    (N),
  .IDX_W((N > 1) ? $clog2(N) : 1)
) u_arb_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .req_i    (req_i),
  .gnt_i    (gnt_o),
  .gnt_idx_i(gnt_idx_o)
);

bind ehn_wrr_arb ehn_arb_chk #(
  .N    (N),
  .IDX_W((N > 1) ? $clog2(N) : 1)
) u_arb_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .req_i    (req_i),
  .gnt_i    (gnt_o),
  .gnt_idx_i(gnt_idx_o)
);

bind ehn_wrr_arb ehn_onehot_chk #(
  .N         (N),
  .ALLOW_ZERO(1),
  .CLOCKED   (1)
) u_hold_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .vec_i(wrr_hold_q)
);

// One-hot encoder: its input must be one-hot or zero (combinational cell, no clock).
bind ehn_onehot_enc ehn_onehot_chk #(
  .N         (N),
  .ALLOW_ZERO(1),
  .CLOCKED   (0)
) u_onehot_in_chk (
  .clk  (1'b0),
  .rst_n(1'b1),
  .vec_i(onehot_i)
);
