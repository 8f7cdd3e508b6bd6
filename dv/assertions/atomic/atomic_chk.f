dv/assertions/atomic/ehn_at_ln_chk.sv
dv/assertions/atomic/ehn_at_wb_chk.sv
dv/assertions/atomic/ehn_at_rt_chk.sv
dv/assertions/atomic/ehn_atomic_bind.sv
