-GN_CCP=8
-GN_IOP=4
-GN_MEM=2
-GTRK_DEPTH=128
-GPA_W=40
-GSF_SETS=2048
