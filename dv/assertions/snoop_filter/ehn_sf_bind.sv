// ehn_sf_bind.sv: attaches the snoop filter's store checker to every one-port bank store, by
// module type. Parameters in the bind statement are those of the bound instance.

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
