SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD := build

# shipped builds: full size and the reduced size laid out by pnr
SIZES := 160_2048 16_256
size_p = $(word 1,$(subst _, ,$(1)))
size_n = $(word 2,$(subst _, ,$(1)))

TOP_SOURCES = $(shell $(PYTHON) scripts/filelist.py dsc_top)

.PHONY: all lint lint-verilator lint-slang elab test test-slow coverage formal width-study targets-16qam targets-slips targets-slips-chain targets-acq sweep-error vv-window chain-loss leak-study mutants synth synth-units pnr pnr-units gate gate-synth gate-reset gate-units gate-llr gate-bench clean

all: lint elab test

lint: lint-verilator lint-slang

# units that are not part of dsc_top yet are linted on their own
UNIT_LINT :=

# one target per size, so that make -j runs the sizes side by side
lint-verilator: $(addprefix lint-verilator-,$(SIZES))

lint-verilator-%:
	@set -e; p=$(call size_p,$*); n=$(call size_n,$*); \
	echo "verilator lint dsc_top P=$$p N=$$n"; \
	verilator --lint-only -Wall -Irtl/include --top-module dsc_top \
	  -GP=$$p -GN=$$n $(TOP_SOURCES); \
	for unit in $(UNIT_LINT); do \
	  echo "verilator lint $$unit P=$$p N=$$n"; \
	  verilator --lint-only -Wall -Irtl/include --top-module $$unit \
	    $$(grep -q "parameter P" rtl/$$unit.v && echo -GP=$$p) \
	    $$(grep -q "parameter N" rtl/$$unit.v && echo -GN=$$n) \
	    $$($(PYTHON) scripts/filelist.py $$unit); \
	done

lint-slang: $(addprefix lint-slang-,$(SIZES))

lint-slang-%:
	@set -e; p=$(call size_p,$*); n=$(call size_n,$*); \
	echo "slang dsc_top P=$$p N=$$n"; \
	slang --quiet -Irtl/include --top dsc_top -G P=$$p -G N=$$n $(TOP_SOURCES); \
	for unit in $(UNIT_LINT); do \
	  echo "slang $$unit P=$$p N=$$n"; \
	  slang --quiet -Irtl/include --top $$unit \
	    $$(grep -q "parameter P" rtl/$$unit.v && echo "-G P=$$p") \
	    $$(grep -q "parameter N" rtl/$$unit.v && echo "-G N=$$n") \
	    $$($(PYTHON) scripts/filelist.py $$unit); \
	done

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for size in 16_256; do \
	  p=$${size%_*}; n=$${size#*_}; \
	  echo "yosys elab P=$$p N=$$n"; \
	  DSC_P=$$p DSC_N=$$n TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab_$$size.log -c syn/elab.tcl; \
	done

# every run of make test writes its coverage data under build/coverage, which starts empty;
# loadgroup keeps the tests that share a cached result on one worker
test:
	rm -rf $(BUILD)/coverage
	$(PYTHON) -m pytest -n $(JOBS) --dist loadgroup -q --durations=20 dv/tests

test-slow:
	$(PYTHON) -m pytest -n $(JOBS) --dist loadgroup -q --durations=20 -m slow dv/tests

# merges the data of the last make test; fails below 90 % or on a cover point not hit
coverage:
	$(PYTHON) scripts/coverage_report.py --data $(BUILD)/coverage --out $(BUILD)/coverage_report

# every proof must pass; sby exits nonzero on a failed or undecided proof
FORMAL_PROOFS := dsc_ctrl_seq dsc_cd_framing

# the proofs run side by side, and sby runs the tasks of each side by side too
formal:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	@mkdir -p $(BUILD)/formal
	@set -e; echo "sby $*"; \
	rm -rf $(BUILD)/formal/$*_*; \
	(cd formal && TMPDIR=/tmp sby -f --prefix ../$(BUILD)/formal/$* $*.sby > /dev/null) || \
	  { tail -n 20 $(BUILD)/formal/$*_*/logfile.txt; exit 1; }; \
	for log in $(BUILD)/formal/$*_*/logfile.txt; do \
	  grep -q "DONE (PASS" $$log || { echo "$$log: not passed"; exit 1; }; \
	done

targets-16qam:
	@mkdir -p $(BUILD)
	$(PYTHON) scripts/targets_16qam.py --out $(BUILD)/targets_16qam.json

targets-slips:
	@mkdir -p $(BUILD)
	$(PYTHON) scripts/targets_slips.py --out $(BUILD)/targets_slips.json
	$(PYTHON) scripts/targets_slips.py --modulation qpsk --out $(BUILD)/targets_slips_qpsk.json

# whole chain model at full size, QPSK and 16QAM, 10^7 symbols each after lock
targets-slips-chain:
	@mkdir -p $(BUILD)
	$(PYTHON) scripts/targets_slips_chain.py --jobs $(JOBS) --out $(BUILD)/targets_slips_chain.json

# QPSK BER and carrier-path slips for every VV_WINDOW length
vv-window:
	@mkdir -p $(BUILD)
	$(PYTHON) scripts/vv_window.py --window 2 --jobs $(JOBS) --out $(BUILD)/vv_window_2.json
	$(PYTHON) scripts/vv_window.py --window 1 0 --words 8000 --no-float --jobs $(JOBS) --out $(BUILD)/vv_window_01.json
	@set -e; for window in 0 1 2; do \
	  json=$(BUILD)/vv_window_slips_$$window.json; \
	  rm -f $$json; \
	  $(PYTHON) scripts/targets_slips.py --modulation qpsk --window $$window --out $$json || \
	    echo "VV_WINDOW $$window over the slip limit"; \
	  test -s $$json || { echo "VV_WINDOW $$window: no result"; exit 1; }; \
	done

targets-acq:
	@mkdir -p $(BUILD)
	$(PYTHON) scripts/targets_acq.py --seeds 1 2 3 --out $(BUILD)/targets_acq.json

# blind-sweep result at 16/256 over links across its reach, eight seeds
sweep-error:
	@mkdir -p $(BUILD)
	$(PYTHON) scripts/sweep_time.py --size reduced --cd -5300 -4000 -2500 -1500 -500 0 500 1500 2500 4000 5300 \
	  --seed 1 2 3 4 5 6 7 8 --words 44000 --jobs $(JOBS) --out $(BUILD)/sweep_error.json

chain-loss:
	$(PYTHON) scripts/chain_loss.py --esn0 9 10 11 --seed 1 2 3

# out-of-band tap norm and output SNR of the adaptation loop per EQ_STEP.LEAK
leak-study:
	$(PYTHON) dv/tests/test_adapt_drift.py --table

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

width-study:
	$(PYTHON) scripts/width_study.py --table sweep --size reduced
	$(PYTHON) scripts/width_study.py --table budget --size full
	$(PYTHON) scripts/width_study.py --table trimmed --size full
	$(PYTHON) scripts/width_study.py --table loading --size full
	$(PYTHON) scripts/width_study.py --table skew --size reduced
	$(PYTHON) scripts/width_study.py --table carrier --modulation 16qam --size full
	$(PYTHON) scripts/width_study.py --table carrier --modulation qpsk --size full
	$(PYTHON) scripts/width_study.py --table mimo --modulation 16qam --size full
	$(PYTHON) scripts/width_study.py --table loop --modulation qpsk --size reduced
	$(PYTHON) scripts/width_study.py --table loop --modulation 16qam --size reduced
	$(PYTHON) scripts/width_study.py --table looptrims --modulation qpsk --size reduced
	$(PYTHON) scripts/width_study.py --table looptrims --modulation 16qam --size reduced
	$(PYTHON) scripts/width_study.py --table foe --modulation qpsk --size reduced
	$(PYTHON) scripts/width_study.py --table foe --modulation 16qam --size reduced
	$(PYTHON) scripts/width_study.py --table acquisition --size full

# synthesis per unit, at most SYNTH_JOBS flow runs at once
FLOW_HOME ?= /opt/orfs/flow
SYNTH_JOBS ?= 2
# virtual memory per flow run in KiB; a unit over it fails instead of swapping the machine
SYNTH_MEMORY_KB ?= 9000000
SYNTH_UNITS := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' syn/units.tsv)
# The flow names two outputs of one Yosys recipe in one rule, so under -j it
# would run Yosys twice on the same unit. Each flow run is kept serial.
FLOW = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DSC_ROOT=$(CURDIR)

# every unit is run even after a failure, so the table lists what is missing
synth:
	@status=0; \
	$(MAKE) -k -j$(SYNTH_JOBS) synth-units || status=1; \
	$(PYTHON) scripts/syn_report.py syn/units.tsv $(BUILD)/synth || status=1; \
	exit $$status

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

synth-%:
	@set -eo pipefail; \
	row=$$(awk -F'\t' -v unit=$* '$$1 == unit' syn/units.tsv); \
	test -n "$$row" || { echo "unit $* is not in syn/units.tsv"; exit 1; }; \
	top=$$(cut -f2 <<< "$$row"); \
	list=$$(cut -f3 <<< "$$row"); \
	params=$$(cut -f4 <<< "$$row" | sed 's/^-$$//' | tr ',=' '  '); \
	files=$$($(PYTHON) scripts/filelist.py $$list | sed 's|^|$(CURDIR)/|' | tr '\n' ' '); \
	work=$(CURDIR)/$(BUILD)/synth/$*; \
	rm -rf $$work; \
	mkdir -p $$work; \
	echo "synth $* ($$top $$params)"; \
	export TMPDIR=/tmp DESIGN_NAME=$$top; \
	ulimit -v $(SYNTH_MEMORY_KB); \
	$(FLOW) WORK_HOME=$$work DSC_UNIT=$$top DSC_FILES="$$files" DSC_PARAMS="$$params" \
	  synth > $$work/flow.log 2>&1 || { tail -20 $$work/flow.log; exit 1; }; \
	libs=$$($(FLOW) DSC_UNIT=$$top print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	DSC_UNIT=$$top DSC_LIBS="$$libs" DSC_REPORT=$$work/timing.txt \
	  DSC_NETLIST=$$work/results/asap7/$$top/base/1_2_yosys.v \
	  sta -no_init -exit syn/sta.tcl > $$work/paths.txt 2>&1 || { tail -20 $$work/paths.txt; exit 1; }

# layout per unit at the reduced size, at most PNR_JOBS flow runs at once
PNR_JOBS ?= 2
PNR_CORES ?= 2
# virtual memory per layout run in KiB
PNR_MEMORY_KB ?= 10000000
UNITS ?= $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' syn/pnr_units.tsv)

# every unit is run even after a failure, so the table lists what is missing
pnr:
	@status=0; \
	$(MAKE) -k -j$(PNR_JOBS) pnr-units || status=1; \
	$(PYTHON) scripts/pnr_report.py syn/pnr_units.tsv $(BUILD)/pnr --units $(UNITS) || status=1; \
	exit $$status

pnr-units: $(addprefix pnr-,$(UNITS))

pnr-%:
	@set -eo pipefail; \
	row=$$(awk -F'\t' -v unit=$* '$$1 == unit' syn/pnr_units.tsv); \
	test -n "$$row" || { echo "unit $* is not in syn/pnr_units.tsv"; exit 1; }; \
	top=$$(cut -f2 <<< "$$row"); \
	list=$$(cut -f3 <<< "$$row"); \
	params=$$(cut -f4 <<< "$$row" | sed 's/^-$$//' | tr ',=' '  '); \
	files=$$($(PYTHON) scripts/filelist.py $$list | sed 's|^|$(CURDIR)/|' | tr '\n' ' '); \
	work=$(CURDIR)/$(BUILD)/pnr/$*; \
	rm -rf $$work; \
	mkdir -p $$work; \
	echo "pnr $* ($$top $$params) started $$(date -u +%H:%M)"; \
	export TMPDIR=/tmp DESIGN_NAME=$$top; \
	ulimit -v $(PNR_MEMORY_KB); \
	flow="$(FLOW) WORK_HOME=$$work DSC_UNIT=$$top NUM_CORES=$(PNR_CORES)"; \
	/usr/bin/time -v -o $$work/usage.txt nice -n 10 $$flow DSC_FILES="$$files" DSC_PARAMS="$$params" \
	  finish > $$work/flow.log 2>&1 || { tail -20 $$work/flow.log; echo "pnr $* failed"; exit 1; }; \
	wc_libs=$$($$flow print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	bc_libs=$$($$flow print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	DSC_WC_LIBS="$$wc_libs" DSC_BC_LIBS="$$bc_libs" DSC_REPORT=$$work/signoff.txt \
	  DSC_RESULTS=$$work/results/asap7/$$top/base \
	  nice -n 10 openroad -no_init -threads $(PNR_CORES) -exit syn/pnr_sta.tcl > $$work/paths.txt 2>&1 || \
	  { tail -20 $$work/paths.txt; exit 1; }; \
	echo "pnr $* finished $$(date -u +%H:%M)"

# gate level at the reduced size, outside CI; GATE_TOP=dsc_ctrl checks one unit
GATE_TOP ?= dsc_top
GATE_PARAMS ?= P=16,N=256
# file lists of rtl/ by name, or .v files by path, comma separated
GATE_LIST ?= $(GATE_TOP)
GATE_OUTPUTS ?= m_llr_valid,m_llr_mode,m_clk_step_valid,m_clk_step_dir,s_apb_pready,s_apb_pslverr,irq
GATE_HIGH ?=
GATE_BENCH ?=
GATE_ENV ?= DSC_P=16 DSC_N=256 DSC_SEED=1
GATE_MEMORY_KB ?= 12000000
GATE_TABLE := dv/tests/cases/gate_units.tsv
# units of the table whose netlists take the place of their RTL in one gate-llr run
GATE_LLR ?= $(GATE_TOP)
GATE_WORK := $(CURDIR)/$(BUILD)/gate/$(GATE_TOP)
GATE_NETLIST := $(GATE_WORK)/results/asap7/$(GATE_TOP)/base/1_2_yosys.v
CELL_MODELS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_UNITS ?= $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' $(GATE_TABLE))

gate: gate-reset gate-llr

gate-synth:
	@set -eo pipefail; \
	files=$$(for item in $$(tr ',' ' ' <<< '$(GATE_LIST)'); do \
	  case $$item in *.v) echo $(CURDIR)/$$item ;; \
	  *) $(PYTHON) scripts/filelist.py $$item | sed 's|^|$(CURDIR)/|' ;; esac; done | tr '\n' ' '); \
	rm -rf $(GATE_WORK); \
	mkdir -p $(GATE_WORK); \
	echo "synth $(GATE_TOP) $(GATE_PARAMS) started $$(date -u +%H:%M)"; \
	export TMPDIR=/tmp DESIGN_NAME=$(GATE_TOP); \
	ulimit -v $(GATE_MEMORY_KB); \
	/usr/bin/time -v -o $(GATE_WORK)/usage.txt nice -n 10 \
	  $(FLOW) WORK_HOME=$(GATE_WORK) DSC_UNIT=$(GATE_TOP) DSC_FILES="$$files" \
	  DSC_PARAMS="$$(sed 's/^-$$//' <<< '$(GATE_PARAMS)' | tr ',=' '  ')" $(GATE_FLOW_ARGS) \
	  synth > $(GATE_WORK)/flow.log 2>&1 || { tail -20 $(GATE_WORK)/flow.log; exit 1; }; \
	grep -E "Elapsed|Maximum resident" $(GATE_WORK)/usage.txt; \
	stat=$(GATE_WORK)/reports/asap7/$(GATE_TOP)/base/synth_stat.txt; \
	cells=$$(awk '/design hierarchy/ {tree = 1} tree && $$NF == "$(GATE_TOP)" {print $$1; exit}' $$stat); \
	test -n "$$cells" || cells=$$(awk '$$NF == "cells" {print $$1; exit}' $$stat); \
	test -n "$$cells" || { echo "no cell count in $$stat"; exit 1; }; \
	echo "$(GATE_TOP): $$cells cells"

gate-reset:
	@ulimit -v $(GATE_MEMORY_KB); \
	$(PYTHON) scripts/gate_sim.py reset --top $(GATE_TOP) --outputs $(GATE_OUTPUTS) --high "$(GATE_HIGH)" \
	  --netlist $(GATE_NETLIST) --cells $(CELL_MODELS) --build $(GATE_WORK)/reset

# every row of the table is synthesized and checked, even after a failure
gate-units:
	@status=0; \
	for unit in $(GATE_UNITS); do \
	  row=$$(awk -F'\t' -v unit=$$unit '$$1 == unit' $(GATE_TABLE)); \
	  test -n "$$row" || { echo "unit $$unit is not in $(GATE_TABLE)"; status=1; continue; }; \
	  args="GATE_TOP=$$(cut -f2 <<< "$$row") GATE_LIST=$$(cut -f3 <<< "$$row")"; \
	  args="$$args GATE_PARAMS=$$(cut -f4 <<< "$$row") GATE_OUTPUTS=$$(cut -f6 <<< "$$row")"; \
	  args="$$args GATE_HIGH=$$(cut -f7 <<< "$$row" | sed 's/^-$$//') GATE_FLOW_ARGS=$$(cut -f8 <<< "$$row" | sed 's/^-$$//')"; \
	  if $(MAKE) --no-print-directory gate-synth gate-reset $$args; then \
	    echo "gate $$unit passed"; \
	  else \
	    echo "gate $$unit failed"; status=1; \
	  fi; \
	done; \
	exit $$status

gate-llr:
	@ulimit -v $(GATE_MEMORY_KB); \
	$(PYTHON) scripts/gate_sim.py llr --top "$(GATE_LLR)" --table $(GATE_TABLE) \
	  --gate-build $(CURDIR)/$(BUILD)/gate --cells $(CELL_MODELS) \
	  --build $(CURDIR)/$(BUILD)/gate/llr_$(subst $(eval) ,_,$(strip $(GATE_LLR)))

# a unit's own bench on its netlist, for example GATE_TOP=dsc_demap GATE_BENCH=tb_demap
gate-bench:
	$(PYTHON) scripts/gate_sim.py bench --top $(GATE_TOP) --bench $(GATE_BENCH) \
	  --env $(GATE_ENV) --netlist $(GATE_NETLIST) --cells $(CELL_MODELS) --build $(GATE_WORK)/bench

clean:
	rm -rf $(BUILD)
