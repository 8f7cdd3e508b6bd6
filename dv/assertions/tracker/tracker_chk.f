dv/assertions/tracker/ehn_trk_again_chk.sv
dv/assertions/tracker/ehn_trk_wait_chk.sv
dv/assertions/tracker/ehn_trk_turn_chk.sv
dv/assertions/tracker/ehn_trk_bind.sv
