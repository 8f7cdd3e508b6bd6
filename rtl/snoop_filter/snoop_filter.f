rtl/snoop_filter/ehn_sf_plru_victim.v
rtl/snoop_filter/ehn_sf_plru_touch.v
rtl/snoop_filter/ehn_sf_row_enc.v
rtl/snoop_filter/ehn_sf_row_dec.v
rtl/snoop_filter/ehn_dir_busy.v
rtl/snoop_filter/ehn_sf_inj.v
rtl/snoop_filter/ehn_sf_iso.v
rtl/snoop_filter/ehn_sf_match.v
rtl/snoop_filter/ehn_sf_store_rf.v
rtl/snoop_filter/ehn_sf_store_bank.v
rtl/snoop_filter/ehn_sf_store.v
rtl/snoop_filter/ehn_sf.v
