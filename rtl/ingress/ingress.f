rtl/ingress/ehn_ing_age.v
rtl/ingress/ehn_ing_req_q.v
rtl/ingress/ehn_ing_wdata.v
rtl/ingress/ehn_ing_head.v
rtl/ingress/ehn_ing_crd.v
rtl/ingress/ehn_ingress.v
rtl/ingress/ehn_ccp_rsp_in.v
rtl/ingress/ehn_ccp_rsp_port.v
rtl/ingress/ehn_ccp_rsp_out.v
