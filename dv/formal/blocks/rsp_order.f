ehn_first_one.v
ehn_onehot_enc.v
ehn_rr_arb.v
ehn_wrr_arb.v
ehn_fifo.v
ehn_skid.v
ehn_parity.v
ehn_ccp_rsp_port.v
ehn_blocks_fv.sv
ehn_rsp_order_chk.sv
ehn_rsp_order_fv.sv
