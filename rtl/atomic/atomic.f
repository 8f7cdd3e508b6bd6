+incdir+rtl/atomic
rtl/atomic/ehn_atomic_wsel.v
rtl/atomic/ehn_atomic_alu.v
rtl/atomic/ehn_atomic_rec.v
rtl/atomic/ehn_atomic.v
