ehn_first_one.v
ehn_onehot_enc.v
ehn_rr_arb.v
ehn_wrr_arb.v
ehn_fifo.v
ehn_skid.v
ehn_pipe_reg.v
ehn_cdc_hs.v
ehn_cdc_rr.v
ehn_sync.v
ehn_arb_chk.sv
ehn_arb_fair_chk.sv
ehn_fifo_chk.sv
ehn_hs_chk.sv
ehn_queue_chk.sv
ehn_onehot_chk.sv
ehn_common_bind.sv
ehn_blocks_bind.sv
ehn_blocks_fv.sv
