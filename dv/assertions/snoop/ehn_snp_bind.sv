// ehn_snp_bind.sv: attaches the snoop unit's checkers to every instance, by module type.
// Parameters in the bind statements are those of the bound instance. The SNP links are
// checked at the ports of ehn_top (ehn_ccp_port_chk) and at the queue FIFOs (common binds);
// the relay channel is checked here at its source register.

bind ehn_snp ehn_snp_chk #(
  .N_CCP    (N_CCP),
  .TRK_DEPTH(TRK_DEPTH),
  .FWD_W    (SNPK_W),
  .PORT_W   (CCP_PORT_W)
) u_snp_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .act_valid_i   (act_valid_i),
  .act_fwd_i     (act_fwd_i),
  .act_fwd_port_i(act_fwd_port_i),
  .act_inv_mask_i(act_inv_mask_i),
  .push_i        (snp_push),
  .push_ready_i  (snp_push_ready),
  .rly_req_i     (snp_rly_req),
  .rly_take_i    (snp_rly_take)
);

bind ehn_snp_q ehn_snp_q_chk #(
  .OUTQ_CNT_W(OUTQ_CNT_W),
  .RAM_CNT_W (RAM_CNT_W)
) u_q_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .outq_valid_i(sq_outq_in_valid),
  .outq_ready_i(sq_outq_in_ready),
  .ram_push_i  (sq_push_ram),
  .ram_cnt_i   (sq_ram_cnt_q),
  .ram_full_i  (RAM_FULL)
);

bind ehn_snp_col ehn_snp_col_chk #(
  .N_CCP    (N_CCP),
  .TRK_DEPTH(TRK_DEPTH),
  .TRK_W    (TRK_W)
) u_col_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .ld_valid_i(ld_valid_i),
  .ld_trk_i  (ld_trk_i),
  .ld_inv_i  (ld_inv_i),
  .ld_fwd_i  (ld_fwd_i),
  .active_i  (col_active_q),
  .inv_i     (col_inv_q),
  .fwd_i     (col_fwd_q),
  .rly_en_i  (col_rly_en_q),
  .rly_i     (col_rly_q),
  .done_i    (done_o)
);

bind ehn_snp_rly ehn_hs_chk #(
  .WIDTH(CCP_PORT_W + CCP_TXN_W + CCP_HID_W)
) u_rly_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(rly_valid_o),
  .ready_i(rly_ready_i),
  .data_i ({rly_port_o, rly_txnid_o, rly_hid_o})
);

// The relay stage S1 holds one entry at most: its registered grant is one-hot or zero.
bind ehn_snp_rly ehn_onehot_chk #(
  .N         (TRK_DEPTH),
  .ALLOW_ZERO(1),
  .CLOCKED   (1)
) u_rly_s1_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .vec_i(rsel_oh_s1)
);
