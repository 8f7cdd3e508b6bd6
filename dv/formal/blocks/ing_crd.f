ehn_ing_crd.v
ehn_ing_head.v
ehn_ccp_rsp_out.v
ehn_ing_crd_chk.sv
ehn_ing_head_chk.sv
ehn_ing_rspo_chk.sv
ehn_ing_bind.sv
ehn_ing_crd_fv.sv
