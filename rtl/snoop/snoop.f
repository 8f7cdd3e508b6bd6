rtl/snoop/ehn_snp_q.v
rtl/snoop/ehn_snp_col.v
rtl/snoop/ehn_snp_rly.v
rtl/snoop/ehn_snp.v
