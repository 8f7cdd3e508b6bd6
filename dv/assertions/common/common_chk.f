dv/assertions/common/ehn_hs_chk.sv
dv/assertions/common/ehn_fifo_chk.sv
dv/assertions/common/ehn_arb_chk.sv
dv/assertions/common/ehn_onehot_chk.sv
dv/assertions/common/ehn_common_bind.sv
dv/assertions/common/ehn_arb_fair_chk.sv
dv/assertions/common/ehn_queue_chk.sv
dv/assertions/common/ehn_blocks_bind.sv
