-GN_CCP=8
-GN_MEM=2
-GTRK_DEPTH=128
-GPA_W=40
