// ehn_ing_bind.sv: attaches the ingress unit's checkers to every instance, by module type.
// Parameters in the bind statements are those of the bound instance. The links are checked
// at the ports of ehn_top (ehn_ccp_port_chk) and the queues by the common FIFO binds; the
// tracker response input of the RSP output is checked here: with the tracker's response
// credits it is never offered to a full queue.

bind ehn_ing_crd ehn_ing_crd_chk #(
  .N_CCP      (N_CCP),
  .REQ_ENTRIES(REQ_ENTRIES),
  .RSV_PORT   (RSV_PORT),
  .SHR        (SHR),
  .CNT_W      (CNT_W),
  .TXN_CNT_W  (TXN_CNT_W),
  .CRD_OUT_MAX(CRD_OUT_MAX),
  .WEIGHT_W   (PORT_WEIGHT_W)
) u_crd_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .weight_i    (cfg_port_weight_i),
  .room2_i     (irsp_room2_i),
  .offer_i     (offer_i),
  .offer_q     (crd_offer_q),
  .gnt_d       (crd_gnt_d),
  .gnt_put_d   (crd_gnt_put_d),
  .gnt_q       (crd_gnt_q),
  .gnt_put_q   (crd_gnt_put_q),
  .dec_i       (crd_dec),
  .inc_i       (crd_inc),
  .adm_get_ok_i(adm_get_ok_o),
  .adm_put_ok_i(adm_put_ok_o),
  .shr_q       (crd_shr_q),
  .cnt_all     (crd_cnt_all),
  .txn_all     (crd_txn_all),
  .rel_all     (crd_rel_all),
  .rcl_all     (crd_rcl_all),
  .used_all    (crd_used_all),
  .clr_i       (clr_i),
  .live_get    (crd_live_get),
  .live_put    (crd_live_put),
  .busy_o      (busy_o)
);

bind ehn_ing_head ehn_ing_head_chk u_head_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .gnt_take_i  (gnt_take_i),
  .held_i      (held_i),
  .head_crd_i  (head_crd_i),
  .crd_wr_i    (crd_wr_i),
  .irsp_ready_i(irsp_ready_i),
  .irsp_valid_o(irsp_valid_o),
  .rty_o       (rty_o),
  .pair_ok_q   (hd_pair_ok_q),
  .pair_bad_q  (hd_pair_bad_q),
  .force_q     (hd_force),
  .retire      (hd_retire),
  .cs_ret      (hd_cs_ret),
  .cs_ans      (hd_cs_ans),
  .head_valid_i(head_valid_i),
  .has_data_i  (head_has_data_i),
  .cslot_pop_o (cslot_pop_o)
);

bind ehn_ccp_rsp_out ehn_ing_rspo_chk u_rspo_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .rsp_valid_i(rsp_valid_i),
  .rsp_ready_o(rsp_ready_o)
);
