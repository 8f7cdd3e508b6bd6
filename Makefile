# Ermine-HN build. Every target runs for CONFIG (soc-cluster or edge-pair) or, with no
# CONFIG, for every shipped configuration. Run from the repository root.
#   make lint    Verilator -Wall and slang per configuration, Verible format check, C check
#   make elab    Yosys (read_slang) per configuration: no latch, loop, undriven or multi-driven net
#   make test    cocotb/pyuvm top-level tests per configuration and the unit benches, one pool
#                (MUTANTS=edge-pair adds the deliberate test bugs to it, as .ci/run does)
#   make synth   ASAP7 synthesis, per-unit cell count and pre-placement timing (not in CI)
#   make pnr     ASAP7 layout of edge-pair unit by unit, timing at WC and BC after routing
#                (not in CI)
#   make formal  exhaustive SPIN check of the protocol rule table, MESI, MOESI and MESIF;
#                SymbiYosys proofs of the arbiters, FIFO, skid buffer and ingress credit
#                counters, and their checkers in a Verilator bench (formal-blocks)
#   make coverage  line, branch and cover-point coverage of the top-level tests
#   make mutants   the deliberate test bugs of doc/test_plan.rst against their tests
#   make format  rewrite the RTL with Verible's formatter
#   make regs    rewrite the files derived from the register description (rtl/regs/*.rdl)

CONFIGS  := soc-cluster edge-pair
CONFIG   ?=
SEL      := $(if $(CONFIG),$(CONFIG),$(CONFIGS))
PY       := build/venv/bin/python
TOP      := ehn_top
RTL_F    := rtl/ehn_top.f
SIM_F    := rtl/common/common_sim.f
VLT      := lint/verilator.vlt
HDL      := $(shell find rtl dv/assertions dv/tb -name '*.v' -o -name '*.sv' 2>/dev/null | sort)
FMT      := --flagfile=lint/verible_format.flags

.PHONY: all lint elab test synth formal formal-protocol format venv clean $(addprefix lint-,$(CONFIGS)) \
        $(addprefix elab-,$(CONFIGS)) $(addprefix test-,$(CONFIGS)) lint-format lint-sw \
        $(addprefix synth-,$(CONFIGS)) \
        lint-tables lint-regs test-unit test-top regs coverage formal-blocks formal-blocks-sim \
        mutants lint-known pnr

all: lint elab test

venv: build/venv/.done
build/venv/.done: dv/requirements.txt
	bash .ci/venv.sh build/venv dv/requirements.txt
	touch $@

lint: $(addprefix lint-,$(SEL)) lint-format lint-sw lint-tables lint-regs lint-known

$(addprefix lint-,$(CONFIGS)): lint-%:
	@echo "== lint $*: verilator"
	verilator --lint-only -Wall --top-module $(TOP) -Irtl/include $(VLT) \
	  -f $(RTL_F) -f $(SIM_F) -f rtl/top/configs/$*.f
	@echo "== lint $*: slang"
	slang --quiet --top $(TOP) -Irtl/include -f $(RTL_F) -f $(SIM_F) -f rtl/top/configs/$*.f

# Every known-issue line of README.md names the failure it excuses (dv/known_issues.py).
lint-known:
	@echo "== lint: README.md's known issues parse"
	python3 dv/known_issues.py check

lint-tables:
	@echo "== lint: generated protocol table is up to date"
	python3 rtl/protocol/gen_pe_rules.py --check

lint-format:
	@echo "== lint: verible format check"
	@rc=0; for f in $(HDL); do \
	  verible-verilog-format $(FMT) --verify $$f >/dev/null 2>&1 || { echo "needs format: $$f"; rc=1; }; \
	done; exit $$rc

lint-sw:
	@echo "== lint: software header and driver"
	gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only -Isw sw/ehn_drv.c

lint-regs: venv
	@echo "== lint: files derived from the register description are up to date"
	$(PY) rtl/regs/gen_regmap.py --check

# Rewrite the files derived from rtl/regs/ehn_regmap.rdl (C headers, IP-XACT, doc tables).
regs: venv
	$(PY) rtl/regs/gen_regmap.py

format:
	verible-verilog-format $(FMT) --inplace $(HDL)

elab: $(addprefix elab-,$(SEL))

$(addprefix elab-,$(CONFIGS)): elab-%:
	@echo "== elab $*: yosys read_slang"
	@mkdir -p build/elab
	yosys -q -l build/elab/$*.log -p "read_slang -Irtl/include \
	  -f $(RTL_F) -f $(SIM_F) -f rtl/top/configs/$*.f --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr"

# Top-level tests of every selected configuration and the unit benches in one runner: every
# simulator builds at the same time and all simulations share one pool of os.cpu_count()
# processes. MUTANTS=<config> also builds the mutant copy and runs the deliberate test bugs in
# that pool (make mutants then judges their results).
MUTANTS ?=
test: venv
	$(PY) dv/run.py $(addprefix --config ,$(SEL)) $(if $(COV_TEST),--coverage $(COV_TEST)) \
	  --unit $(if $(filter $(MUTANTS),$(SEL)),--mutants $(MUTANTS))

# Coverage is collected in edge-pair, the smallest configuration, by the simulations make test
# runs anyway; soc-cluster's simulator is built without it (its coverage build took over 30
# minutes, which CI's time does not allow). make coverage CONFIG=soc-cluster builds and runs
# soc-cluster with coverage.
COV_CONFIGS := edge-pair
COV_TEST    := $(filter $(COV_CONFIGS),$(SEL))
COV_SEL     := $(if $(CONFIG),$(CONFIG),$(COV_CONFIGS))

test-top: venv
	$(PY) dv/run.py $(addprefix --config ,$(SEL)) $(if $(COV_TEST),--coverage $(COV_TEST))

# The unit testbenches alone, under pytest (each builds both shipped sizes; make test runs
# them in its pool).
test-unit: venv
	$(PY) -m pytest -q -s -p no:cacheprovider dv/tests/unit

$(addprefix test-,$(CONFIGS)): test-%: venv
	$(PY) dv/run.py --config $* $(if $(filter $*,$(COV_CONFIGS)),--coverage)

# Each configuration in turn; NUM_CORES in the environment limits the flow's threads.
synth: $(addprefix synth-,$(SEL))

$(addprefix synth-,$(CONFIGS)): synth-%: venv
	bash syn/run_synth.sh $*

# Layout (release sign-off, not in CI): edge-pair, the smallest configuration, unit by unit
# through the stock flow (syn/run_pnr.sh); CONFIG names another. EHN_PNR_UNITS selects units.
pnr: venv
	bash syn/run_pnr.sh $(if $(CONFIG),$(CONFIG),edge-pair)

# make formal: the SPIN searches of the rule table (formal-protocol) and the SymbiYosys proofs
# of the control blocks (formal-blocks), FORMAL_JOBS (default: the machine's cores) at a time,
# each with its result line (dv/formal/run_formal.py); a job that does not end PASS fails
# unless README.md's "## Known issues" section lists that failure (dv/known_issues.py, as
# "- test `formal-blocks::<task>`: fails with ..." or `formal-protocol::<bound>/<mode>`). Then the block properties as concurrent
# SVA in a Verilator bench (formal-blocks-sim). SPIN is installed when missing.
# The rule table is one for every configuration: the SPIN check runs once per directory mode,
# at the two bounds of doc/test_plan.rst (Protocol model check): one line (with one request
# that no client of its class may send), and two lines in a set of one way
# (back-invalidation). Rows that a search never matches are judged against
# dv/formal/protocol/unmatched_rows.txt.
FORMAL_JOBS ?= $(shell nproc)
SPIN_ONE_LINE := --mesi 2 --rc 1 --lines 1 --budget 3 --mesi-atomic --illegal
SPIN_EVICTION := --mesi 2 --rc 1 --lines 2 --ways 1 --budget 2 --rc-budget 1 --mesi-atomic \
                 --memlim 6000
SPIN_BOUNDS := --spin one-line="$(SPIN_ONE_LINE)" --spin eviction="$(SPIN_EVICTION)"
SPIN_INSTALL := command -v spin >/dev/null || { apt-get update -q && apt-get install -y -q spin; }
BLOCK_PROOFS := rr_arb_n4 rr_arb_n5 wrr_arb_n3_w2 fifo_d1 fifo_d3 fifo_d4 skid ing_crd ing_crd_e6 \
                ing_crd_cover cdc_rr cdc_rr_core1 cdc_rr_apb1 cdc_rr_cover cdc_rr_r4 \
                cdc_rr_core1_r4 cdc_rr_apb1_r4 cdc_rr_r4_cover cdc_rr_live_r4 rsp_order
BLOCK_TB_SRC := rtl/common/ehn_first_one.v rtl/common/ehn_onehot_enc.v rtl/common/ehn_rr_arb.v \
                rtl/common/ehn_wrr_arb.v rtl/common/ehn_fifo.v rtl/common/ehn_skid.v \
                rtl/common/ehn_pipe_reg.v rtl/common/ehn_cdc_hs.v rtl/common/ehn_sync.v \
                rtl/ingress/ehn_ing_crd.v rtl/ingress/ehn_ing_head.v rtl/ingress/ehn_ccp_rsp_out.v \
                -f dv/assertions/common/common_chk.f -f dv/assertions/ingress/ingress_chk.f \
                dv/formal/blocks/ehn_blocks_fv.sv dv/formal/blocks/ehn_ing_crd_fv.sv \
                dv/formal/blocks/ehn_blocks_tb.sv

formal:
	@$(SPIN_INSTALL)
	@rc=0; \
	python3 dv/formal/run_formal.py --jobs $(FORMAL_JOBS) $(SPIN_BOUNDS) \
	  --blocks $(BLOCK_PROOFS) || rc=1; \
	$(MAKE) --no-print-directory formal-blocks-sim || rc=1; \
	$(MAKE) --no-print-directory formal-cdc-sim || rc=1; \
	exit $$rc

formal-protocol:
	@$(SPIN_INSTALL)
	python3 dv/formal/run_formal.py --jobs $(FORMAL_JOBS) $(SPIN_BOUNDS)

formal-blocks:
	@rc=0; \
	python3 dv/formal/run_formal.py --jobs $(FORMAL_JOBS) --blocks $(BLOCK_PROOFS) || rc=1; \
	$(MAKE) --no-print-directory formal-blocks-sim || rc=1; \
	exit $$rc

# Two benches: the control blocks (ehn_blocks_tb) and the RSP output's ERR order
# (ehn_rsp_order_tb, rsp_order_tb.f), each built once and run on seeds 1 to 3.
formal-blocks-sim:
	@echo "== formal-blocks: the block properties as concurrent SVA in Verilator"
	@for tb in blocks rsp_order; do \
	  dir=build/formal/$${tb}_tb; mkdir -p $$dir; \
	  case $$tb in blocks) src="$(BLOCK_TB_SRC)";; *) src="-f dv/formal/blocks/rsp_order_tb.f";; esac; \
	  verilator --binary --assert --coverage-line --coverage-user -Wno-fatal -O2 \
	    --Mdir $$dir --top-module ehn_$${tb}_tb -Irtl/include $$src > $$dir/build.log 2>&1 || \
	    { echo "FAIL  $$tb bench: build error ($$dir/build.log)"; tail -5 $$dir/build.log; exit 1; }; \
	  for seed in 1 2 3; do \
	    $$dir/Vehn_$${tb}_tb +verilator+seed+$$seed +verilator+coverage+file+$$dir/seed$$seed.dat \
	      > $$dir/seed$$seed.log 2>&1; rc=$$?; \
	    if [ $$rc -ne 0 ] || ! grep -q "cycles done" $$dir/seed$$seed.log; then \
	      echo "FAIL  $$tb bench seed $$seed (exit $$rc): $$dir/seed$$seed.log"; \
	      tail -5 $$dir/seed$$seed.log; exit 1; fi; \
	    echo "PASS  $$tb bench seed $$seed: $$(grep 'cycles done' $$dir/seed$$seed.log)"; \
	  done; \
	done

# formal-cdc-sim: the request/response crossing (ehn_cdc_rr) in a Verilator random bench
# (dv/formal/blocks/ehn_cdc_rr_tb.sv, file list cdc_rr_tb.f): the interface properties of
# dv/assertions/common/ehn_cdc_rr_chk.sv as concurrent SVA and the bench's scoreboard, on two
# asynchronous clocks, random resets of each side and synchronizers that resolve a changed level
# either way. Two seed groups of CDC_SEEDS seeds, CDC_CYCLES core or APB cycles each:
# stated_ratio (100 and 500 MHz with jitter, seeds 1...) and any_ratio (seeds 1001...). A seed
# passes only with exit status 0, its "cycles done" line and no error; one result line per
# group, judged by dv/known_issues.py as formal-cdc-sim::<group>; a build error fails.
CDC_TB_F   := dv/formal/blocks/cdc_rr_tb.f
CDC_TB_DIR := build/formal/cdc_rr_tb
CDC_SEEDS  := 100
CDC_CYCLES := 40000
.PHONY: formal-cdc-sim
formal-cdc-sim:
	@echo "== formal-cdc-sim: the request/response crossing's properties in a random bench"
	@mkdir -p $(CDC_TB_DIR)
	@verilator --binary --assert --timing -Wno-fatal -O2 --timescale 1ps/1ps --Mdir $(CDC_TB_DIR) \
	  --top-module ehn_cdc_rr_tb -f $(CDC_TB_F) > $(CDC_TB_DIR)/build.log 2>&1 || \
	  { echo "FAIL  formal-cdc-sim: build error ($(CDC_TB_DIR)/build.log)"; exit 1; }
	@rc=0; for g in 0 1; do \
	  case $$g in 0) name=stated_ratio;; *) name=any_ratio;; esac; fails=""; n=0; req=0; \
	  for i in $$(seq 1 $(CDC_SEEDS)); do seed=$$((g * 1000 + i)); log=$(CDC_TB_DIR)/seed$$seed.log; \
	    $(CDC_TB_DIR)/Vehn_cdc_rr_tb +verilator+seed+$$seed +group=$$g +cycles=$(CDC_CYCLES) \
	      > $$log 2>&1; st=$$?; \
	    if [ $$st -eq 0 ] && grep -q "cycles done" $$log && ! grep -q "%Error" $$log; then \
	      n=$$((n + 1)); req=$$((req + $$(sed -n "s/.*cycles done: \([0-9]*\) requests.*/\1/p" $$log))); \
	    else fails="$$fails$$(grep -o -m1 "CHECK [a-z_0-9]*" $$log || echo "CHECK no_result_exit_$$st") (seed $$seed)\n"; fi; \
	  done; \
	  if [ -z "$$fails" ]; then line=$$(python3 dv/known_issues.py test formal-cdc-sim::$$name --pass); \
	  else line=$$(python3 dv/known_issues.py test formal-cdc-sim::$$name --fail "$$(printf "$$fails")"); fi || rc=1; \
	  echo "$$line: $$n of $(CDC_SEEDS) seeds pass, $(CDC_CYCLES) cycles each, $$req requests$$( \
	    [ -z "$$fails" ] || printf "$$fails" | awk '{c[$$2]++; if (!($$2 in f)) f[$$2] = $$4} \
	      END {for (k in c) printf "; %s in %d seeds (first: seed %s", k, c[k], f[k]}')"; \
	done; exit $$rc

# Coverage: make test builds the COV_CONFIGS simulators with coverage (dv/run.py --coverage)
# and each of their top-level tests writes build/sim/<config>/<test>/coverage.dat; this merges
# and reports them
# (dv/coverage/cov_report.py). A configuration without complete data from its current build
# runs its top-level tests first.
coverage: venv
	@for c in $(COV_SEL); do \
	  $(PY) dv/coverage/cov_report.py --config $$c --check-data >/dev/null 2>&1 || \
	    { echo "== coverage: no complete data for $$c; running its top-level tests"; \
	      $(PY) dv/run.py --config $$c --coverage || exit 1; }; \
	done
	$(PY) dv/coverage/cov_report.py $(addprefix --config ,$(COV_SEL))

# Deliberate test bugs (doc/test_plan.rst): every row's line is in edge-pair, the smallest
# configuration, so all run there from one build of the mutant copy. Judges the results that
# make test MUTANTS=edge-pair left for this tree; without them runs the table's tests and rows.
MUT_JOBS ?= $(shell nproc)
mutants: venv
	$(PY) dv/mutants/run_mutants.py --config edge-pair --jobs $(MUT_JOBS)

clean:
	rm -rf build/sim build/elab build/syn build/formal build/coverage build/mutants
