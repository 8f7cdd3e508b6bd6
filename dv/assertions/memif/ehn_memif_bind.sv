// ehn_memif_bind.sv: attaches the memory interface's checkers to every instance, by module
// type: the read inputs and md streams (ehn_memif) and each port's B matching (ehn_memif_wch).
// Parameters are those of the bound instance.

bind ehn_memif ehn_mi_chk #(
  .N_MEM (N_MEM),
  .LINE_W(LINE_W)
) u_mi_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .rd_valid_i(rd_valid_i),
  .rd_ready_i(rd_ready_o),
  .rd_line_i (rd_line_i),
  .md_valid_i(md_valid_o),
  .md_ready_i(md_ready_i),
  .md_beat_i (md_beat_o),
  .md_last_i (md_last_o)
);

bind ehn_memif_wch ehn_mi_wch_chk #(
  .WBB_DEPTH(WBB_DEPTH)
) u_wch_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .bmatch_i    (wch_bmatch),
  .await_i     (wch_await_q),
  .bvalid_i    (mem_bvalid_i),
  .tmo_take_i  (wch_tmo_take),
  .fin_valid_i (fin_valid_o),
  .fin_lost_i  (fin_lost_o),
  .fin_newest_i(wch_newest)
);
