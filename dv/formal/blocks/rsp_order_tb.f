-Irtl/include
rtl/common/ehn_first_one.v
rtl/common/ehn_onehot_enc.v
rtl/common/ehn_rr_arb.v
rtl/common/ehn_fifo.v
rtl/common/ehn_parity.v
rtl/ingress/ehn_ccp_rsp_port.v
dv/formal/blocks/ehn_blocks_fv.sv
dv/formal/blocks/ehn_rsp_order_chk.sv
dv/formal/blocks/ehn_rsp_order_fv.sv
dv/formal/blocks/ehn_rsp_order_tb.sv
