+incdir+rtl/dtx
rtl/dtx/ehn_dtx_tbl.v
rtl/dtx/ehn_dtx_fmt.v
rtl/dtx/ehn_dtx_word.v
rtl/dtx/ehn_dtx_dec.v
rtl/dtx/ehn_dtx_mstrm.v
rtl/dtx/ehn_dtx_fwd.v
rtl/dtx/ehn_dtx_sel.v
rtl/dtx/ehn_dtx_dq.v
rtl/dtx/ehn_dtx_at.v
rtl/dtx/ehn_dtx.v
