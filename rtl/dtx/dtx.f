+incdir+rtl/dtx
rtl/dtx/ehn_dtx_tbl.v
rtl/dtx/ehn_dtx_strm.v
rtl/dtx/ehn_dtx_swb.v
rtl/dtx/ehn_dtx_port.v
rtl/dtx/ehn_dtx.v
