+incdir+rtl/include
-f rtl/common/common.f
-f rtl/dtx/dtx.f
