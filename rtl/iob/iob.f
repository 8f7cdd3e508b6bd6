rtl/iob/ehn_iob_dec.v
rtl/iob/ehn_iob_split.v
rtl/iob/ehn_iob_ord.v
rtl/iob/ehn_iob_rd.v
rtl/iob/ehn_iob_wr.v
rtl/iob/ehn_iob_port.v
rtl/iob/ehn_iob.v
