// ehn_sm_bind.sv: attaches the safety manager's checkers to every instance, by module type.
// Parameters in the bind statements are those of the bound instance.

bind ehn_sm_tmo ehn_sm_tmo_chk #(
  .TRK_DEPTH(TRK_DEPTH),
  .KINDS    (TMO_KINDS)
) u_tmo_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .pick_i    (to_pick_q),
  .pick_vld_i(to_pick_vld_q),
  .take_i    (to_take)
);
