# SymbiYosys proofs of the small control blocks (make formal-blocks, dv/formal/run_formal.py).
# The common cells: abc pdr (unbounded) proves every assertion that the bind files of
# dv/assertions/common attach to the block in its harness (ehn_blocks_fv.sv), at the
# parameters of the task's read_slang -G options; a task that has not ended after 900 s stops
# with TIMEOUT, which fails.
# The credit counters (ehn_ing_crd, harness ehn_ing_crd_fv.sv with the ingress checker):
# k-induction (smtbmc yices, depth 4) of the properties together with the harness's
# strengthening invariants, all assertions in one task per size: ing_crd at edge-pair's size
# (2 ports, 14 entries), ing_crd_e6 at 6 entries. ing_crd_cover reaches every cover point of
# the credit checker (one per property) at 6 entries, so that a proof made vacuous by its
# assumptions is seen.
# The request/response crossing (ehn_cdc_rr, harness ehn_cdc_rr_fv.sv under its global-clock
# top ehn_cdc_rr_fv_top.sv, multiclock on; read_slang leaves ehn_sync as a black box that the
# synchronizer model ehn_sync_meta_fv.v, read with -formal, fills): abc pdr (unbounded,
# --keep-going so that every property gets its verdict) of the harness's properties; cdc_rr
# with every reset the page allows, cdc_rr_core1 with one core-side reset after the first and
# no second APB-side one, cdc_rr_apb1 with one APB-side reset after the first and no second
# core-side one. cdc_rr_cover reaches the harness's cover points (depth 80 steps). The *_r4
# tasks add the clock ratio of the stated 100 MHz APB and 500 MHz core clocks (at least four
# core-side edges between two APB-side edges, MIN_DST_EDGES of the top); cdc_rr_r4_cover
# reaches the cover points at the stated clocks themselves (FIXED_CLK of the top, depth 200
# steps); cdc_rr_live_r4 adds the latency bounds of the cycles table (LIVE of the harness: no
# reset after the first, a responder with the register block's timing). In cdc_rr_live_r4 the
# eleven other properties are assumed (chformal after prep): cdc_rr_r4 proves them in an
# environment that contains this task's (the same clock ratio, resets at any time), so the
# assumption is sound, and the prover is left the two latency bounds.
# The RSP output's ordering of an ERR behind relays (ehn_ccp_rsp_port, harness
# ehn_rsp_order_fv.sv with the ghost checker ehn_rsp_order_chk.sv; doc/coherent_port.rst, Error
# response and ordering rule 10): abc pdr (unbounded) of rsp_order, a tracker-queue RSPH_ERR
# leaving on hrsp only after every relay written into the relay queue before it; payloads
# reduced to the opcode and txnid bit 0. The same property as concurrent SVA runs in the
# Verilator bench ehn_rsp_order_tb.sv (file list rsp_order_tb.f).
[tasks]
rr_arb_n4 pdr
rr_arb_n5 pdr
wrr_arb_n3_w2 pdr
fifo_d3 pdr
fifo_d4 pdr
fifo_d1 pdr
skid pdr
ing_crd crd kind
ing_crd_e6 crd kind
ing_crd_cover crd
cdc_rr cdc cdcp
cdc_rr_core1 cdc cdcp
cdc_rr_apb1 cdc cdcp
cdc_rr_cover cdc
cdc_rr_r4 cdc cdcp r4
cdc_rr_core1_r4 cdc cdcp r4
cdc_rr_apb1_r4 cdc cdcp r4
cdc_rr_r4_cover cdc r4
cdc_rr_live_r4 cdc cdcp r4
rsp_order rsp

[options]
pdr: mode prove
pdr: timeout 900
kind: mode prove
kind: depth 4
kind: timeout 900
ing_crd_cover: mode cover
ing_crd_cover: depth 20
ing_crd_cover: timeout 600
cdc: multiclock on
cdcp: mode prove
cdcp: timeout 900
cdc_rr_cover: mode cover
cdc_rr_cover: depth 80
cdc_rr_cover: timeout 600
cdc_rr_r4_cover: mode cover
cdc_rr_r4_cover: depth 200
cdc_rr_r4_cover: timeout 600
rsp: mode prove
rsp: timeout 900

[engines]
pdr: abc pdr
kind: smtbmc yices
ing_crd_cover: smtbmc boolector
cdcp: abc --keep-going pdr
cdc_rr_cover: smtbmc yices
cdc_rr_r4_cover: smtbmc yices
rsp: abc pdr

[script]
rr_arb_n4:     read_slang -DFORMAL --top ehn_rr_arb_fv -G N=4 -f files.f
rr_arb_n5:     read_slang -DFORMAL --top ehn_rr_arb_fv -G N=5 -f files.f
wrr_arb_n3_w2: read_slang -DFORMAL --top ehn_wrr_arb_fv -G N=3 -G WEIGHT_W=2 -f files.f
fifo_d3:       read_slang -DFORMAL --top ehn_fifo_fv -G WIDTH=3 -G DEPTH=3 -f files.f
fifo_d4:       read_slang -DFORMAL --top ehn_fifo_fv -G WIDTH=3 -G DEPTH=4 -f files.f
fifo_d1:       read_slang -DFORMAL --top ehn_fifo_fv -G WIDTH=3 -G DEPTH=1 -f files.f
skid:          read_slang -DFORMAL --top ehn_skid_fv -G WIDTH=3 -f files.f
ing_crd:       read_slang -DFORMAL -I. --top ehn_ing_crd_fv -f files.f -f ing_crd.f
ing_crd_e6:    read_slang -DFORMAL -I. --top ehn_ing_crd_fv -G REQ_ENTRIES=6 -f files.f -f ing_crd.f
ing_crd_cover: read_slang -DFORMAL -I. --top ehn_ing_crd_fv -G REQ_ENTRIES=6 -f files.f -f ing_crd.f
cdc_rr:        read_slang -DFORMAL --top ehn_cdc_rr_fv --blackboxed-module ehn_sync -f cdc_rr.f
cdc_rr: read_verilog -formal -sv ehn_sync_meta_fv.v
cdc_rr: read_verilog -formal -sv ehn_cdc_rr_fv_top.sv
cdc_rr: hierarchy -top ehn_cdc_rr_fv_top
cdc_rr_core1:  read_slang -DFORMAL --top ehn_cdc_rr_fv --blackboxed-module ehn_sync -G SRC_RESETS=0 -G DST_RESETS=1 -f cdc_rr.f
cdc_rr_core1: read_verilog -formal -sv ehn_sync_meta_fv.v
cdc_rr_core1: read_verilog -formal -sv ehn_cdc_rr_fv_top.sv
cdc_rr_core1: hierarchy -top ehn_cdc_rr_fv_top
cdc_rr_apb1:   read_slang -DFORMAL --top ehn_cdc_rr_fv --blackboxed-module ehn_sync -G SRC_RESETS=1 -G DST_RESETS=0 -f cdc_rr.f
cdc_rr_apb1: read_verilog -formal -sv ehn_sync_meta_fv.v
cdc_rr_apb1: read_verilog -formal -sv ehn_cdc_rr_fv_top.sv
cdc_rr_apb1: hierarchy -top ehn_cdc_rr_fv_top
cdc_rr_cover:  read_slang -DFORMAL --top ehn_cdc_rr_fv --blackboxed-module ehn_sync -f cdc_rr.f
cdc_rr_cover: read_verilog -formal -sv ehn_sync_meta_fv.v
cdc_rr_cover: read_verilog -formal -sv ehn_cdc_rr_fv_top.sv
cdc_rr_cover: hierarchy -top ehn_cdc_rr_fv_top
cdc_rr_r4:     read_slang -DFORMAL --top ehn_cdc_rr_fv --blackboxed-module ehn_sync -f cdc_rr.f
cdc_rr_r4: read_verilog -formal -sv ehn_sync_meta_fv.v
cdc_rr_r4: read_verilog -formal -sv ehn_cdc_rr_fv_top.sv
cdc_rr_r4: chparam -set MIN_DST_EDGES 4 ehn_cdc_rr_fv_top
cdc_rr_r4: hierarchy -top ehn_cdc_rr_fv_top
cdc_rr_core1_r4: read_slang -DFORMAL --top ehn_cdc_rr_fv --blackboxed-module ehn_sync -G SRC_RESETS=0 -G DST_RESETS=1 -f cdc_rr.f
cdc_rr_core1_r4: read_verilog -formal -sv ehn_sync_meta_fv.v
cdc_rr_core1_r4: read_verilog -formal -sv ehn_cdc_rr_fv_top.sv
cdc_rr_core1_r4: chparam -set MIN_DST_EDGES 4 ehn_cdc_rr_fv_top
cdc_rr_core1_r4: hierarchy -top ehn_cdc_rr_fv_top
cdc_rr_apb1_r4: read_slang -DFORMAL --top ehn_cdc_rr_fv --blackboxed-module ehn_sync -G SRC_RESETS=1 -G DST_RESETS=0 -f cdc_rr.f
cdc_rr_apb1_r4: read_verilog -formal -sv ehn_sync_meta_fv.v
cdc_rr_apb1_r4: read_verilog -formal -sv ehn_cdc_rr_fv_top.sv
cdc_rr_apb1_r4: chparam -set MIN_DST_EDGES 4 ehn_cdc_rr_fv_top
cdc_rr_apb1_r4: hierarchy -top ehn_cdc_rr_fv_top
cdc_rr_r4_cover: read_slang -DFORMAL --top ehn_cdc_rr_fv --blackboxed-module ehn_sync -f cdc_rr.f
cdc_rr_r4_cover: read_verilog -formal -sv ehn_sync_meta_fv.v
cdc_rr_r4_cover: read_verilog -formal -sv ehn_cdc_rr_fv_top.sv
cdc_rr_r4_cover: chparam -set MIN_DST_EDGES 4 -set FIXED_CLK 1 ehn_cdc_rr_fv_top
cdc_rr_r4_cover: hierarchy -top ehn_cdc_rr_fv_top
cdc_rr_live_r4: read_slang -DFORMAL --top ehn_cdc_rr_fv --blackboxed-module ehn_sync -G SRC_RESETS=0 -G DST_RESETS=0 -G LIVE=1 -f cdc_rr.f
cdc_rr_live_r4: read_verilog -formal -sv ehn_sync_meta_fv.v
cdc_rr_live_r4: read_verilog -formal -sv ehn_cdc_rr_fv_top.sv
cdc_rr_live_r4: chparam -set MIN_DST_EDGES 4 ehn_cdc_rr_fv_top
cdc_rr_live_r4: hierarchy -top ehn_cdc_rr_fv_top
rsp_order:     read_slang -DFORMAL -I. --top ehn_rsp_order_fv -f rsp_order.f
prep
cdc_rr_live_r4: chformal -assert2assume ehn_cdc_rr_fv/p_*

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
../../../rtl/common/ehn_cdc_rr.v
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
crd: ing_crd.f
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
cdc: cdc_rr.f
cdc: ../../../dv/formal/blocks/ehn_sync_meta_fv.v
cdc: ../../../dv/formal/blocks/ehn_cdc_rr_fv.sv
cdc: ../../../dv/formal/blocks/ehn_cdc_rr_fv_top.sv
rsp: rsp_order.f
rsp: ../../../rtl/common/ehn_parity.v
rsp: ../../../rtl/ingress/ehn_ccp_rsp_port.v
rsp: ../../../dv/formal/blocks/ehn_rsp_order_chk.sv
rsp: ../../../dv/formal/blocks/ehn_rsp_order_fv.sv
rsp: ../../../rtl/include/ehn_defs.vh
