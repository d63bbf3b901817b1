# Tenino-TM build and check targets

SHELL := /bin/bash
export TMPDIR ?= /tmp

TOP       := tn_top
FILELIST  := rtl/tn_top.f
SMALL     := -GNUM_PORTS=4 -GNUM_CELLS=4096 -GNUM_CLASSES=4 -GNUM_GROUPS=256
BUILD     := build
JOBS      ?= $(shell nproc)

.PHONY: all check lint test elab formal mutants clean

all: lint test elab

# the README's test command, run by continuous integration
check: lint test elab formal mutants

lint:
	verilator --lint-only -Wall -f $(FILELIST) --top-module $(TOP)
	verilator --lint-only -Wall -f $(FILELIST) --top-module $(TOP) $(SMALL)
	slang -q -f $(FILELIST) --top $(TOP)
	slang -q -f $(FILELIST) --top $(TOP) -G NUM_PORTS=4 -G NUM_CELLS=4096 -G NUM_CLASSES=4 -G NUM_GROUPS=256
	cc -fsyntax-only -Wall -Werror -x c sw/tn_regs.h

test:
	python3 -m pytest -q -n $(JOBS) dv

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/default.log -c syn/elab.tcl
	YOSYS_ELAB_SMALL=1 yosys -q -l $(BUILD)/elab/small.log -c syn/elab.tcl

formal:
	bash dv/formal/run.sh

mutants:
	python3 dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD)
