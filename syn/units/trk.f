+incdir+rtl/include
-f rtl/common/common.f
-f rtl/tracker/tracker.f
