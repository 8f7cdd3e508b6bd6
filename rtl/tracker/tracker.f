rtl/tracker/ehn_trk_dec.v
rtl/tracker/ehn_trk_pick.v
rtl/tracker/ehn_trk_evt.v
rtl/tracker/ehn_trk_age.v
rtl/tracker/ehn_trk_old.v
rtl/tracker/ehn_trk_sel.v
rtl/tracker/ehn_trk_alloc.v
rtl/tracker/ehn_trk_wake.v
rtl/tracker/ehn_trk_entry.v
rtl/tracker/ehn_trk_out.v
rtl/tracker/ehn_trk_frep.v
rtl/tracker/ehn_trk.v
