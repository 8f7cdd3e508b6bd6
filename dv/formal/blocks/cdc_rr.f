ehn_cdc_rr.v
ehn_sync_meta_fv.v
ehn_cdc_rr_fv.sv
