// ehn_trk_bind.sv: attaches the tracker checkers, by module type. Parameters in the bind
// statement are those of the bound instance.

bind ehn_trk_entry ehn_trk_again_chk #(
  .TRK_DEPTH(TRK_DEPTH),
  .VIC_MASK (VIC_MASK)
) u_again_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .valid_i   (valid_q),
  .again_i   (again_q),
  .again_go_i(again_go_q),
  .complete_i(complete_q)
);

bind ehn_trk_entry ehn_trk_wait_chk #(
  .TRK_DEPTH(TRK_DEPTH)
) u_wait_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .valid_i   (valid_q),
  .set_wake_i(set_wake),
  .vic_wake_i(vic_wake),
  .set_woke_i(set_woke_q),
  .vic_woke_i(vic_woke_q)
);

bind ehn_trk_out ehn_trk_turn_chk u_turn_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .wk_valid_i   (wk_valid_q),
  .lk_ready_i   (lk_ready_i),
  .lk_new_want_i(lk_new_want_i)
);
