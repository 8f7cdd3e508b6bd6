-GN_CCP=2
-GN_IOP=1
-GN_MEM=1
-GTRK_DEPTH=16
-GPA_W=40
