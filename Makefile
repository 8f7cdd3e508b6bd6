# Ermine-HN build. Every target runs for CONFIG (soc-cluster or edge-pair) or, with no
# CONFIG, for every shipped configuration. Run from the repository root.
#   make lint    Verilator -Wall and slang per configuration, Verible format check, C check
#   make elab    Yosys (read_slang) per configuration: no latch, loop, undriven or multi-driven net
#   make test    cocotb/pyuvm tests per configuration (builds the simulator once per configuration)
#   make synth   ASAP7 synthesis, per-unit cell count and pre-placement timing (not in CI)
#   make formal  exhaustive SPIN check of the protocol rule table, MESI, MOESI and MESIF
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
        lint-tables lint-regs test-unit test-top regs

all: lint elab test

venv: build/venv/.done
build/venv/.done: dv/requirements.txt
	bash .ci/venv.sh build/venv dv/requirements.txt
	touch $@

lint: $(addprefix lint-,$(SEL)) lint-format lint-sw lint-tables lint-regs

$(addprefix lint-,$(CONFIGS)): lint-%:
	@echo "== lint $*: verilator"
	verilator --lint-only -Wall --top-module $(TOP) -Irtl/include $(VLT) \
	  -f $(RTL_F) -f $(SIM_F) -f rtl/top/configs/$*.f
	@echo "== lint $*: slang"
	slang --quiet --top $(TOP) -Irtl/include -f $(RTL_F) -f $(SIM_F) -f rtl/top/configs/$*.f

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

# Top-level tests of every selected configuration in one runner: the configurations build at
# the same time and all their simulations share one pool of os.cpu_count() processes.
test: venv test-top test-unit

test-top: venv
	$(PY) dv/run.py $(addprefix --config ,$(SEL))

# Unit testbenches of the tracker and the snoop filter (each builds both shipped sizes).
test-unit: venv
	$(PY) -m pytest -q -s -p no:cacheprovider dv/tests/unit

$(addprefix test-,$(CONFIGS)): test-%: venv
	$(PY) dv/run.py --config $*

# Each configuration in turn; NUM_CORES in the environment limits the flow's threads.
synth: $(addprefix synth-,$(SEL))

$(addprefix synth-,$(CONFIGS)): synth-%: venv
	bash syn/run_synth.sh $*

# The rule table is one for every configuration: the SPIN check runs once per directory mode,
# at the two bounds of doc/test_plan.rst (Protocol model check): one line, and two lines in a
# set of one way (back-invalidation). It installs spin when missing.
SPIN_ONE_LINE := --mesi 2 --rc 1 --lines 1 --budget 3 --mesi-atomic
SPIN_EVICTION := --mesi 2 --rc 1 --lines 2 --ways 1 --budget 2 --rc-budget 1 --mesi-atomic \
                 --memlim 6000

formal: formal-protocol

formal-protocol:
	@command -v spin >/dev/null || { apt-get update -q && apt-get install -y -q spin; }
	@rc=0; \
	python3 dv/formal/protocol/run_spin.py $(SPIN_ONE_LINE) || rc=1; \
	python3 dv/formal/protocol/run_spin.py $(SPIN_EVICTION) || rc=1; \
	exit $$rc

clean:
	rm -rf build/sim build/elab build/syn build/formal
