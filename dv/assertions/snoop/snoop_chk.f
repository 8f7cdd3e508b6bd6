dv/assertions/snoop/ehn_snp_chk.sv
dv/assertions/snoop/ehn_snp_col_chk.sv
dv/assertions/snoop/ehn_snp_q_chk.sv
dv/assertions/snoop/ehn_snp_bind.sv
