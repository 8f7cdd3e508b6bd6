ehn_cdc_rr.v
ehn_sync.v
ehn_cdc_rr_fv.sv
