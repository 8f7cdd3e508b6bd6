+incdir+rtl/include
-f dv/assertions/common/common_chk.f
dv/assertions/ports/ehn_ccp_link_chk.sv
dv/assertions/ports/ehn_ccp_port_chk.sv
dv/assertions/ports/ehn_axi4_chk.sv
dv/assertions/ports/ehn_apb4_chk.sv
dv/assertions/ehn_top_bind.sv
-f dv/assertions/snoop/snoop_chk.f
-f dv/assertions/ingress/ingress_chk.f
-f dv/assertions/snoop_filter/sf_chk.f
-f dv/assertions/safety/safety_chk.f
-f dv/assertions/atomic/atomic_chk.f
-f dv/assertions/tracker/tracker_chk.f
-f dv/assertions/memif/memif_chk.f
-f dv/assertions/links/links_chk.f
