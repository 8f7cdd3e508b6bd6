// ehn_sf_bind.sv: attaches the snoop filter checkers by module type: the store checker to every
// one-port bank store, the own-read checker to the sweep and clear, the hit checker to the
// filter. Parameters in the bind statement are those of the bound instance.

bind ehn_sf_store_bank ehn_sf_store_chk #(
  .BANKS   (BANKS),
  .WB_DEPTH(WB_DEPTH)
) u_store_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .sweep_i    (sweep_i),
  .bank_rd_i  (bank_rd),
  .bank_wd_i  (bank_wd),
  .bank_dr_i  (bank_dr),
  .drain_oh_i (drain_oh),
  .rd_wb_hit_i(rd_wb_hit),
  .wr_push_i  (wr_push),
  .wb_valid_i (wb_valid_q),
  .wb_match_i (wb_match)
);

bind ehn_sf_iso ehn_sf_own_chk #(
  .SF_SETS    (SF_SETS),
  .SLOT_PERIOD(SLOT_PERIOD)
) u_own_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .take_i    (take_o),
  .rd_i      (rd_o),
  .active_i  (active_o),
  .pipe_i    (pipe_q),
  .mark_i    (mark_o),
  .clr_i     (clr_o),
  .clr_busy_i(clr_busy_o),
  .busy_i    (busy_o),
  .left_i    (left_o)
);

bind ehn_sf ehn_sf_match_chk #(
  .WAYS(SF_WAYS)
) u_match_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .valid_i  (sf_valid_l2_q),
  .hit_vec_i(u_match.mt_hit_vec)
);
