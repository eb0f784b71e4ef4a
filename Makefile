SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD := build

# shipped builds: full size and the reduced size laid out by pnr
SIZES := 160_2048 16_256
size_p = $(word 1,$(subst _, ,$(1)))
size_n = $(word 2,$(subst _, ,$(1)))

TOP_SOURCES = $(shell $(PYTHON) scripts/filelist.py dsc_top)

.PHONY: all lint lint-verilator lint-slang elab test test-slow formal width-study mutants clean

all: lint elab test

lint: lint-verilator lint-slang

# units that are not part of dsc_top yet are linted on their own
UNIT_LINT := dsc_cd_est dsc_ctrl_seq dsc_monitor

lint-verilator:
	@set -e; for size in $(SIZES); do \
	  p=$${size%_*}; n=$${size#*_}; \
	  echo "verilator lint dsc_top P=$$p N=$$n"; \
	  verilator --lint-only -Wall -Irtl/include --top-module dsc_top \
	    -GP=$$p -GN=$$n $(TOP_SOURCES); \
	  for unit in $(UNIT_LINT); do \
	    echo "verilator lint $$unit P=$$p N=$$n"; \
	    verilator --lint-only -Wall -Irtl/include --top-module $$unit \
	      $$(grep -q "parameter P" rtl/$$unit.v && echo -GP=$$p) \
	      $$(grep -q "parameter N" rtl/$$unit.v && echo -GN=$$n) \
	      $$($(PYTHON) scripts/filelist.py $$unit); \
	  done; \
	done

lint-slang:
	@set -e; for size in $(SIZES); do \
	  p=$${size%_*}; n=$${size#*_}; \
	  echo "slang dsc_top P=$$p N=$$n"; \
	  slang --quiet -Irtl/include --top dsc_top -G P=$$p -G N=$$n $(TOP_SOURCES); \
	  for unit in $(UNIT_LINT); do \
	    echo "slang $$unit P=$$p N=$$n"; \
	    slang --quiet -Irtl/include --top $$unit \
	      $$(grep -q "parameter P" rtl/$$unit.v && echo "-G P=$$p") \
	      $$(grep -q "parameter N" rtl/$$unit.v && echo "-G N=$$n") \
	      $$($(PYTHON) scripts/filelist.py $$unit); \
	  done; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for size in 16_256; do \
	  p=$${size%_*}; n=$${size#*_}; \
	  echo "yosys elab P=$$p N=$$n"; \
	  DSC_P=$$p DSC_N=$$n TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab_$$size.log -c syn/elab.tcl; \
	done

test:
	$(PYTHON) -m pytest -n $(JOBS) -q dv/tests

test-slow:
	$(PYTHON) -m pytest -n $(JOBS) -q -m slow dv/tests

# every proof must pass; sby exits nonzero on a failed or undecided proof
FORMAL_PROOFS := dsc_ctrl_seq

formal:
	@mkdir -p $(BUILD)/formal
	@set -e; for proof in $(FORMAL_PROOFS); do \
	  echo "sby $$proof"; \
	  rm -rf $(BUILD)/formal/$${proof}_*; \
	  (cd formal && TMPDIR=/tmp sby -f --prefix ../$(BUILD)/formal/$$proof $$proof.sby > /dev/null) || \
	    { tail -n 20 $(BUILD)/formal/$${proof}_*/logfile.txt; exit 1; }; \
	  for log in $(BUILD)/formal/$${proof}_*/logfile.txt; do \
	    grep -q "DONE (PASS" $$log || { echo "$$log: not passed"; exit 1; }; \
	  done; \
	done

mutants:
	$(PYTHON) scripts/mutants.py run --jobs 4

width-study:
	$(PYTHON) scripts/width_study.py --table sweep --size reduced
	$(PYTHON) scripts/width_study.py --table budget --size full
	$(PYTHON) scripts/width_study.py --table trimmed --size full
	$(PYTHON) scripts/width_study.py --table loading --size full

clean:
	rm -rf $(BUILD)
