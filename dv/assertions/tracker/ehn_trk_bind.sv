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
