// ehn_trk_unit_bind.sv: valid/ready checkers on the tracker's five channels for the tracker's
// unit testbench (the tracker has no bound checkers of its own in dv/assertions/ yet). Each
// ehn_hs_chk checks that valid is held until ready and the payload is stable while stalled:
// on in_* it checks the testbench's ingress driver, on lk_*, mr_*, mw_* and rsp_* the tracker.
// Widths are sums of the port widths of doc/architecture.rst (ehn_defs.vh field widths).

bind ehn_trk ehn_hs_chk #(
  .WIDTH(PA_W + 21 + CCP_WD_SLOT_W)
) u_trk_in_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(in_valid_i),
  .ready_i(in_ready_o),
  .data_i ({in_src_i, in_class_i, in_opcode_i, in_txnid_i, in_addr_i, in_aop_i, in_asize_i,
            in_wslot_i})
);

bind ehn_trk ehn_hs_chk #(
  .WIDTH(LINE_W + TRK_W + 17)
) u_trk_lk_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(lk_valid_o),
  .ready_i(lk_ready_i),
  .data_i ({lk_line_o, lk_trk_o, lk_src_o, lk_class_o, lk_opcode_o, lk_txnid_o, lk_spec_rd_o})
);

bind ehn_trk ehn_hs_chk #(
  .WIDTH(LINE_W + TRK_W)
) u_trk_mr_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(mr_valid_o),
  .ready_i(mr_ready_i),
  .data_i ({mr_trk_o, mr_line_o})
);

bind ehn_trk ehn_hs_chk #(
  .WIDTH(LINE_W + TRK_W + CCP_PORT_W + CCP_WD_SLOT_W)
) u_trk_mw_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(mw_valid_o),
  .ready_i(mw_ready_i),
  .data_i ({mw_trk_o, mw_line_o, mw_port_o, mw_slot_o})
);

bind ehn_trk ehn_hs_chk #(
  .WIDTH(28)
) u_trk_rsp_hs_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .valid_i(rsp_valid_o),
  .ready_i(rsp_ready_i),
  .data_i ({rsp_port_o, rsp_opcode_o, rsp_txnid_o, rsp_hid_o, rsp_grant_o, rsp_ack_cnt_o})
);
