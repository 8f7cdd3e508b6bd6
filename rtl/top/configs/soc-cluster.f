-GN_CCP=8
-GN_IOP=4
-GN_MEM=2
-GTRK_DEPTH=128
-GSF_SETS=2048
-GSF_WAYS=16
-GIOP_DATA_W=128
-GIOP_ID_W=4
-GPA_W=40
-GIOP_ADDR_W=48
-GCCP_RC_MASK="8'b00000000"
