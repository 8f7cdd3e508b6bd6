dv/assertions/ingress/ehn_ing_crd_chk.sv
dv/assertions/ingress/ehn_ing_head_chk.sv
dv/assertions/ingress/ehn_ing_rspo_chk.sv
dv/assertions/ingress/ehn_ing_bind.sv
