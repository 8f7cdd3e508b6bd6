// ehn_top_link_bind.sv: binds the link checkers (dv/assertions/links) to the internal
// valid/ready links that ehn_top wires between its units (doc/architecture.rst, Interfaces
// between units), by the wire names of ehn_top's instance connections. The external ports are
// checked by ehn_top_bind.sv. Checks use ehn_top's synchronized core reset. Not bound: the
// I/O bridge's DAT input (iod_*, valid only), the action and the event ports (no ready).

bind ehn_top ehn_lnk_req_chk #(
  .SRC_W  (SRC_W),
  .CLASS_W(CLASS_W),
  .OPC_W  (CCP_REQ_OPC_W),
  .TXN_W  (CCP_TXN_W),
  .PA_W   (PA_W),
  .AOP_W  (CCP_AOP_W),
  .ASIZE_W(CCP_ASIZE_W),
  .SLOT_W (CCP_WD_SLOT_W)
) u_lnk_req_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (ing_req_valid),
  .ready_i (ing_req_ready),
  .src_i   (ing_req_src),
  .class_i (ing_req_class),
  .opcode_i(ing_req_opcode),
  .txnid_i (ing_req_txnid),
  .addr_i  (ing_req_addr),
  .aop_i   (ing_req_aop),
  .asize_i (ing_req_asize),
  .wslot_i (ing_req_wslot)
);

bind ehn_top ehn_lnk_ioreq_chk #(
  .SRC_W(SRC_W),
  .OPC_W(CCP_REQ_OPC_W),
  .TXN_W(CCP_TXN_W),
  .PA_W (PA_W)
) u_lnk_ioreq_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (iob_req_valid),
  .ready_i (ing_iob_req_ready),
  .src_i   (iob_req_src),
  .opcode_i(iob_req_opcode),
  .txnid_i (iob_req_txnid),
  .addr_i  (iob_req_addr)
);

bind ehn_top ehn_lnk_irsp_chk #(
  .N    (N_CCP),
  .OPC_W(CCP_RSP_OPC_W),
  .TXN_W(CCP_TXN_W)
) u_lnk_irsp_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (ing_irsp_valid),
  .ready_i (rspo_irsp_ready),
  .opcode_i(ing_irsp_opcode),
  .txnid_i (ing_irsp_txnid),
  .class_i (ing_irsp_class)
);

bind ehn_top ehn_lnk_lk_chk #(
  .LINE_W(LINE_W),
  .SIDE_W(SIDE_W)
) u_lnk_lk_chk (
  .clk    (clk),
  .rst_n  (core_rst_n),
  .valid_i(sf_lk_valid),
  .ready_i(sf_lk_ready),
  .line_i (trk_lk_line),
  .side_i (trk_lk_side),
  .kill_i (trk_lk_kill)
);

bind ehn_top ehn_lnk_mr_chk #(
  .TRK_W (TRK_W),
  .LINE_W(LINE_W)
) u_lnk_mr_chk (
  .clk    (clk),
  .rst_n  (core_rst_n),
  .valid_i(trk_mr_valid),
  .ready_i(mi_mr_ready),
  .trk_i  (trk_mr_trk),
  .line_i (trk_mr_line)
);

bind ehn_top ehn_lnk_mw_chk #(
  .TRK_W (TRK_W),
  .LINE_W(LINE_W),
  .PORT_W(CCP_PORT_W),
  .SLOT_W(CCP_WD_SLOT_W),
  .TXN_W (CCP_TXN_W)
) u_lnk_mw_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (trk_mw_valid),
  .ready_i (mi_mw_ready),
  .trk_i   (trk_mw_trk),
  .line_i  (trk_mw_line),
  .port_i  (trk_mw_port),
  .slot_i  (trk_mw_slot),
  .poison_i(trk_mw_poison),
  .io_i    (trk_mw_io),
  .txnid_i (trk_mw_txnid)
);

bind ehn_top ehn_lnk_md_chk #(
  .N     (N_MEM),
  .TRK_W (TRK_W),
  .BEAT_W(EHN_BEAT_W)
) u_lnk_md_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (mi_md_valid),
  .ready_i (dtx_md_ready),
  .trk_i   (mi_md_trk),
  .beat_i  (mi_md_beat),
  .last_i  (mi_md_last),
  .data_i  (mi_md_data),
  .poison_i(mi_md_poison)
);

bind ehn_top ehn_lnk_sd_chk #(
  .N     (N_CCP),
  .OPC_W (CCP_DAT_OPC_W),
  .HID_W (CCP_HID_W),
  .BEAT_W(EHN_BEAT_W)
) u_lnk_sd_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (ing_snp_dat_valid),
  .ready_i (dtx_sd_ready),
  .opcode_i(ing_snp_dat_opcode),
  .hid_i   (ing_snp_dat_hid),
  .beat_i  (ing_snp_dat_beat),
  .data_i  (ing_snp_dat_data),
  .poison_i(ing_snp_dat_poison)
);

bind ehn_top ehn_lnk_lwb_chk #(
  .TRK_W (TRK_W),
  .LINE_W(LINE_W),
  .DATA_W(EHN_LINE_W)
) u_lnk_swb_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (dtx_swb_valid),
  .ready_i (mi_swb_ready),
  .trk_i   (dtx_swb_trk),
  .line_i  (dtx_swb_line),
  .data_i  (dtx_swb_data),
  .poison_i(dtx_swb_poison)
);

bind ehn_top ehn_lnk_lwb_chk #(
  .TRK_W (TRK_W),
  .LINE_W(LINE_W),
  .DATA_W(EHN_LINE_W)
) u_lnk_at_wb_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (at_wb_valid),
  .ready_i (mi_wb_ready),
  .trk_i   (at_wb_trk),
  .line_i  (at_wb_line),
  .data_i  (at_wb_data),
  .poison_i(at_wb_poison)
);

bind ehn_top ehn_lnk_at_chk #(
  .TRK_W (TRK_W),
  .PORT_W(CCP_PORT_W),
  .TXN_W (CCP_TXN_W),
  .DATA_W(EHN_LINE_W)
) u_lnk_at_ln_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (at_ln_valid),
  .ready_i (at_ln_ready),
  .trk_i   (at_ln_trk),
  .port_i  ({CCP_PORT_W{1'b0}}),
  .txnid_i ({CCP_TXN_W{1'b0}}),
  .data_i  (at_ln_data),
  .poison_i(at_ln_poison)
);

bind ehn_top ehn_lnk_at_chk #(
  .TRK_W (TRK_W),
  .PORT_W(CCP_PORT_W),
  .TXN_W (CCP_TXN_W),
  .DATA_W(EHN_LINE_W)
) u_lnk_at_rt_chk (
  .clk     (clk),
  .rst_n   (core_rst_n),
  .valid_i (at_rt_valid),
  .ready_i (at_rt_ready),
  .trk_i   (at_rt_trk),
  .port_i  (at_rt_port),
  .txnid_i (at_rt_txnid),
  .data_i  (at_rt_data),
  .poison_i(at_rt_poison)
);

bind ehn_top ehn_lnk_rsp_chk #(
  .PORT_W (CCP_PORT_W),
  .OPC_W  (CCP_RSP_OPC_W),
  .TXN_W  (CCP_TXN_W),
  .HID_W  (CCP_HID_W),
  .GRANT_W(CCP_GRANT_W),
  .ACK_W  (CCP_ACK_W)
) u_lnk_rsp_chk (
  .clk      (clk),
  .rst_n    (core_rst_n),
  .valid_i  (trk_rsp_valid),
  .ready_i  (rspo_rsp_ready),
  .port_i   (trk_rsp_port),
  .opcode_i (trk_rsp_opcode),
  .txnid_i  (trk_rsp_txnid),
  .hid_i    (trk_rsp_hid),
  .grant_i  (trk_rsp_grant),
  .ack_cnt_i(trk_rsp_ack_cnt),
  .io_i     (trk_rsp_io)
);

bind ehn_top ehn_lnk_rly_chk #(
  .PORT_W(CCP_PORT_W),
  .TXN_W (CCP_TXN_W),
  .HID_W (CCP_HID_W)
) u_lnk_rly_chk (
  .clk    (clk),
  .rst_n  (core_rst_n),
  .valid_i(snp_rly_valid),
  .ready_i(rspo_rly_ready),
  .port_i (snp_rly_port),
  .txnid_i(snp_rly_txnid),
  .hid_i  (snp_rly_hid)
);
