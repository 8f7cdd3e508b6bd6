dv/assertions/links/ehn_lnk_ready_chk.sv
dv/assertions/links/ehn_lnk_req_chk.sv
dv/assertions/links/ehn_lnk_ioreq_chk.sv
dv/assertions/links/ehn_lnk_irsp_chk.sv
dv/assertions/links/ehn_lnk_lk_chk.sv
dv/assertions/links/ehn_lnk_mr_chk.sv
dv/assertions/links/ehn_lnk_mw_chk.sv
dv/assertions/links/ehn_lnk_md_chk.sv
dv/assertions/links/ehn_lnk_sd_chk.sv
dv/assertions/links/ehn_lnk_lwb_chk.sv
dv/assertions/links/ehn_lnk_at_chk.sv
dv/assertions/links/ehn_lnk_rsp_chk.sv
dv/assertions/links/ehn_lnk_rly_chk.sv
dv/assertions/links/ehn_top_link_bind.sv
