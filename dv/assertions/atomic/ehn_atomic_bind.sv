// ehn_atomic_bind.sv: attaches the atomic unit's interface checkers to every instance, by
// module type: the operand capture with its slot read and release (op_*), the line input
// (ln_*), the write-back with its done event (wb_*, done_*) and the old-line return (rt_*).
// Parameters are those of the bound instance.

bind ehn_atomic ehn_at_op_chk #(
  .SLOT_W(CCP_WD_SLOT_W)
) u_op_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .op_valid_i    (op_valid_i),
  .op_port_i     (op_port_i),
  .op_slot_i     (op_slot_i),
  .op_wd_port_i  (op_wd_port_o),
  .op_wd_slot_i  (op_wd_slot_o),
  .op_rel_valid_i(op_rel_valid_o),
  .op_rel_port_i (op_rel_port_o),
  .op_rel_slot_i (op_rel_slot_o)
);

bind ehn_atomic ehn_at_ln_chk #(
  .TRK_DEPTH(TRK_DEPTH)
) u_ln_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .op_valid_i (op_valid_i),
  .op_trk_i   (op_trk_i),
  .ln_valid_i (ln_valid_i),
  .ln_ready_i (ln_ready_o),
  .ln_trk_i   (ln_trk_i),
  .ln_data_i  (ln_data_i),
  .ln_poison_i(ln_poison_i)
);

bind ehn_atomic ehn_at_wb_chk #(
  .TRK_DEPTH(TRK_DEPTH),
  .LINE_W   (LINE_W)
) u_wb_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .wb_valid_i  (wb_valid_o),
  .wb_ready_i  (wb_ready_i),
  .wb_trk_i    (wb_trk_o),
  .wb_line_i   (wb_line_o),
  .wb_data_i   (wb_data_o),
  .wb_poison_i (wb_poison_o),
  .done_valid_i(done_valid_o),
  .done_trk_i  (done_trk_o)
);

bind ehn_atomic ehn_at_rt_chk #(
  .TRK_DEPTH(TRK_DEPTH)
) u_rt_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .rt_valid_i (rt_valid_o),
  .rt_ready_i (rt_ready_i),
  .rt_trk_i   (rt_trk_o),
  .rt_port_i  (rt_port_o),
  .rt_txnid_i (rt_txnid_o),
  .rt_data_i  (rt_data_o),
  .rt_poison_i(rt_poison_o)
);
