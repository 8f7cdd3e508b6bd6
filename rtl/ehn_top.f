+incdir+rtl/include
-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/tracker/tracker.f
-f rtl/snoop_filter/snoop_filter.f
-f rtl/protocol/protocol.f
-f rtl/snoop/snoop.f
-f rtl/dtx/dtx.f
-f rtl/memif/memif.f
-f rtl/atomic/atomic.f
-f rtl/iob/iob.f
-f rtl/safety/safety.f
-f rtl/regs/regs.f
rtl/top/ehn_top.v
