dv/assertions/memif/ehn_mi_chk.sv
dv/assertions/memif/ehn_mi_wch_chk.sv
dv/assertions/memif/ehn_memif_bind.sv
