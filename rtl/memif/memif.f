rtl/memif/ehn_memif_fold.v
rtl/memif/ehn_memif_wbb.v
rtl/memif/ehn_memif_rdq.v
rtl/memif/ehn_memif_wch.v
rtl/memif/ehn_memif_rret.v
rtl/memif/ehn_memif.v
