rtl/common/ehn_cdc_rr.v
dv/formal/blocks/ehn_sync_rand_sim.v
dv/assertions/common/ehn_cdc_rr_chk.sv
dv/formal/blocks/ehn_cdc_rr_tb.sv
