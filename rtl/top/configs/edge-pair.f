-GN_CCP=2
-GN_IOP=1
-GN_MEM=1
-GTRK_DEPTH=16
-GSF_SETS=64
-GSF_WAYS=4
-GIOP_DATA_W=64
-GIOP_ID_W=4
-GPA_W=40
-GIOP_ADDR_W=48
-GCCP_RC_MASK="2'b10"
