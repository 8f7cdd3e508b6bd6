rtl/safety/ehn_sm_src.v
rtl/safety/ehn_sm_flt.v
rtl/safety/ehn_sm_tmo.v
rtl/safety/ehn_sm_ctl.v
rtl/safety/ehn_sm_inj.v
rtl/safety/ehn_sm.v
