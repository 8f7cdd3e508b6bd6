dv/assertions/safety/ehn_sm_tmo_chk.sv
dv/assertions/safety/ehn_sm_bind.sv
