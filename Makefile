# Ermine-HN build. Every target runs for CONFIG (soc-cluster or edge-pair) or, with no
# CONFIG, for every shipped configuration. Run from the repository root.
#   make lint    Verilator -Wall and slang per configuration, Verible format check, C check
#   make elab    Yosys (read_slang) per configuration: no latch, loop, undriven or multi-driven net
#   make test    cocotb/pyuvm tests per configuration (builds the simulator once per configuration)
#   make synth   synthesis and pre-placement timing of soc-cluster in ASAP7 (not in CI)
#   make format  rewrite the RTL with Verible's formatter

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

.PHONY: all lint elab test synth format venv clean $(addprefix lint-,$(CONFIGS)) \
        $(addprefix elab-,$(CONFIGS)) $(addprefix test-,$(CONFIGS)) lint-format lint-sw \
        lint-tables test-unit test-top

all: lint elab test

venv: build/venv/.done
build/venv/.done: dv/requirements.txt
	bash .ci/venv.sh build/venv dv/requirements.txt
	touch $@

lint: $(addprefix lint-,$(SEL)) lint-format lint-sw lint-tables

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
	gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -Isw sw/ehn_drv.c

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

synth: venv
	bash syn/run_synth.sh soc-cluster

clean:
	rm -rf build/sim build/elab build/syn
