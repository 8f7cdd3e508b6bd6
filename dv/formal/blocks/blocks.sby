# SymbiYosys proofs of the small control blocks (make formal-blocks). Each task proves, with
# abc pdr (unbounded), every assertion that the bind files of dv/assertions/common (and, for
# ing_crd, the ingress checker) attach to the block in its harness (ehn_blocks_fv.sv,
# ehn_ing_crd_fv.sv), at the parameters of the task's read_slang -G options. A task that has
# not ended after 900 s (600 s for ing_crd, at edge-pair's size) stops with TIMEOUT, which
# fails.
[tasks]
rr_arb_n4
rr_arb_n5
wrr_arb_n3_w2
fifo_d3
fifo_d4
fifo_d1
skid
ing_crd_e6 crd
ing_crd crd crd_full

[options]
~crd_full: timeout 900
crd_full: timeout 600
mode prove

[engines]
abc pdr

[script]
rr_arb_n4:     read_slang -DFORMAL --top ehn_rr_arb_fv -G N=4 -f files.f
rr_arb_n5:     read_slang -DFORMAL --top ehn_rr_arb_fv -G N=5 -f files.f
wrr_arb_n3_w2: read_slang -DFORMAL --top ehn_wrr_arb_fv -G N=3 -G WEIGHT_W=2 -f files.f
fifo_d3:       read_slang -DFORMAL --top ehn_fifo_fv -G WIDTH=3 -G DEPTH=3 -f files.f
fifo_d4:       read_slang -DFORMAL --top ehn_fifo_fv -G WIDTH=3 -G DEPTH=4 -f files.f
fifo_d1:       read_slang -DFORMAL --top ehn_fifo_fv -G WIDTH=3 -G DEPTH=1 -f files.f
skid:          read_slang -DFORMAL --top ehn_skid_fv -G WIDTH=3 -f files.f
crd_full:      read_slang -DFORMAL -I. --top ehn_ing_crd_fv -f files.f ehn_ing_crd.v ehn_ing_head.v ehn_ccp_rsp_out.v ehn_ing_crd_chk.sv ehn_ing_head_chk.sv ehn_ing_rspo_chk.sv ehn_ing_bind.sv ehn_ing_crd_fv.sv
ing_crd_e6:    read_slang -DFORMAL -I. --top ehn_ing_crd_fv -G REQ_ENTRIES=6 -G CLIENT_TXNS=4 -f files.f ehn_ing_crd.v ehn_ing_head.v ehn_ccp_rsp_out.v ehn_ing_crd_chk.sv ehn_ing_head_chk.sv ehn_ing_rspo_chk.sv ehn_ing_bind.sv ehn_ing_crd_fv.sv
prep

[files]
files.f
../../../rtl/common/ehn_first_one.v
../../../rtl/common/ehn_onehot_enc.v
../../../rtl/common/ehn_rr_arb.v
../../../rtl/common/ehn_wrr_arb.v
../../../rtl/common/ehn_fifo.v
../../../rtl/common/ehn_skid.v
../../../rtl/common/ehn_pipe_reg.v
../../../rtl/common/ehn_cdc_hs.v
../../../rtl/common/ehn_sync.v
../../../dv/assertions/common/ehn_arb_chk.sv
../../../dv/assertions/common/ehn_arb_fair_chk.sv
../../../dv/assertions/common/ehn_fifo_chk.sv
../../../dv/assertions/common/ehn_hs_chk.sv
../../../dv/assertions/common/ehn_queue_chk.sv
../../../dv/assertions/common/ehn_onehot_chk.sv
../../../dv/assertions/common/ehn_common_bind.sv
../../../dv/assertions/common/ehn_blocks_bind.sv
../../../dv/formal/blocks/ehn_blocks_fv.sv
crd: ../../../rtl/ingress/ehn_ing_crd.v
crd: ../../../rtl/ingress/ehn_ing_head.v
crd: ../../../rtl/ingress/ehn_ccp_rsp_out.v
crd: ../../../dv/assertions/ingress/ehn_ing_crd_chk.sv
crd: ../../../dv/assertions/ingress/ehn_ing_head_chk.sv
crd: ../../../dv/assertions/ingress/ehn_ing_rspo_chk.sv
crd: ../../../dv/assertions/ingress/ehn_ing_bind.sv
crd: ../../../dv/formal/blocks/ehn_ing_crd_fv.sv
crd: ../../../rtl/include/ehn_defs.vh
crd: ../../../rtl/include/ehn_regmap.vh
