dv/assertions/snoop_filter/ehn_sf_store_chk.sv
dv/assertions/snoop_filter/ehn_sf_own_chk.sv
dv/assertions/snoop_filter/ehn_sf_match_chk.sv
dv/assertions/snoop_filter/ehn_sf_bind.sv
