SHELL := /bin/bash
export TMPDIR ?= /tmp

TOP       := tn_top
FILELIST  := rtl/tn_top.f
SMALL     := -GNUM_PORTS=4 -GNUM_CELLS=4096 -GNUM_CLASSES=4 -GNUM_GROUPS=256
BUILD     := build
JOBS      ?= $(shell nproc)
ORFS      = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk

.PHONY: all check check-static check-mutants lint test measure coverage elab formal formal-qm mutants synth synth-units pnr gate gate-units clean

all: lint test elab

# readme test command, run by ci
# Each side chain gets one job on two cores, so that the mutants' time limits hold, and at
# most two elsewhere, because every eqy job of the mutants starts a Yosys of about 1.6 GB.
SIDE_JOBS  := $(if $(filter 1 2,$(JOBS)),1,2)
CHECK_JOBS := $(if $(filter 1 2,$(JOBS)),2,3)

check:
	$(MAKE) -j$(CHECK_JOBS) --output-sync=target coverage check-static check-mutants COVERAGE_TOGGLE=0

check-static:
	$(MAKE) -j$(SIDE_JOBS) --output-sync=target lint
	$(MAKE) elab
	$(MAKE) formal JOBS=$(SIDE_JOBS)

check-mutants:
	$(MAKE) mutants JOBS=$(SIDE_JOBS)

# the macro build is the one that synthesis reads, with the macro models in place of the macros
ASAP7     := -DTN_ASAP7 syn/macros/fakeram7_256x256.v syn/macros/fakeregfile_128x64.v
LINT_STEPS := lint-verilator-full lint-verilator-small lint-slang-full lint-slang-small \
              lint-verilator-asap7-full lint-verilator-asap7-small lint-slang-asap7-full \
              lint-slang-asap7-small lint-header
.PHONY: $(LINT_STEPS)

lint: $(LINT_STEPS)

lint-verilator-full:
	verilator --lint-only -Wall -f $(FILELIST) --top-module $(TOP)

lint-verilator-small:
	verilator --lint-only -Wall -f $(FILELIST) --top-module $(TOP) $(SMALL)

lint-slang-full:
	slang -q -f $(FILELIST) --top $(TOP)

lint-slang-small:
	slang -q -f $(FILELIST) --top $(TOP) $(SMALL)

lint-verilator-asap7-full:
	verilator --lint-only -Wall -f $(FILELIST) $(ASAP7) --top-module $(TOP)

lint-verilator-asap7-small:
	verilator --lint-only -Wall -f $(FILELIST) $(ASAP7) --top-module $(TOP) $(SMALL)

lint-slang-asap7-full:
	slang -q -f $(FILELIST) $(ASAP7) --top $(TOP)

lint-slang-asap7-small:
	slang -q -f $(FILELIST) $(ASAP7) --top $(TOP) $(SMALL)

lint-header:
	cc -fsyntax-only -Wall -Werror -x c sw/tn_regs.h

# compiler cache for the Verilator models, used when ccache is installed
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
# worksteal hands each worker one block of the sorted list and lets an idle worker take over
# the end of another's, so the 16-port build and the 4-port build are compiled side by side
PYTEST    := python3 -m pytest -q -n $(JOBS) --dist worksteal --durations=25

test:
	$(PYTEST) -m "not measure" dv

# the full-length measurement runs that the README's figures name, and the 16-port repeats
# of testcases that make test runs at 4 ports
measure:
	$(PYTEST) -m measure dv

COVERAGE_TOGGLE ?= 1

# hit files of earlier runs would count towards the cover points
coverage:
	rm -rf $(BUILD)/coverage/data
	find $(BUILD)/coverage -name cover_points.json -delete 2>/dev/null || true
	TN_COVERAGE=1 TN_COVERAGE_TOGGLE=$(COVERAGE_TOGGLE) $(PYTEST) -m "not measure" dv
	python3 dv/coverage/report.py
	python3 dv/top/cover_points.py $(BUILD)/coverage

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/default.log -c syn/elab.tcl
	YOSYS_ELAB_SMALL=1 yosys -q -l $(BUILD)/elab/small.log -c syn/elab.tcl

formal:
	JOBS=$(JOBS) bash dv/formal/run.sh

# the tn_qm conservation proof, left out of make formal for its run time
formal-qm:
	JOBS=$(JOBS) bash dv/formal/run.sh dv/formal/long/tn_qm.sby; status=$$?; \
	for log in $(BUILD)/formal/tn_qm_*.log; do \
	  printf '%-24s %s CPU-s\n' "$$(basename $$log .log)" \
	    "$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$$/\1/p' $$log)"; \
	done; exit $$status

mutants:
	MUTANT_JOBS=$(JOBS) python3 dv/mutants/run_mutants.py

# every unit mapped and timed on its own at full size, smallest first, one at a
# time on two threads, summary in build/synth/logs/asap7/<unit>/full/1_4_unit.log,
# then the largest structures of each and the connections between them
SYNTH_UNITS := tn_arb tn_wd tn_fl tn_sch tn_csr tn_ing_port tn_egr_port tn_adm \
               tn_mcr tn_qm tn_egr tn_buf tn_ing
FULL_FLOW    = $(ORFS) WORK_HOME=$(CURDIR)/$(BUILD)/synth NUM_CORES=2 TN_SIZE=full TN_UNIT=$(unit)
UNIT_REPORT  = RUN_SCRIPT=$(CURDIR)/syn/report_unit.tcl RUN_LOG_NAME_STEM=1_4_unit run

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	$(foreach unit,$(SYNTH_UNITS),$(FULL_FLOW) synth && $(FULL_FLOW) $(UNIT_REPORT) &&) true
	python3 syn/area_table.py $(foreach unit,$(SYNTH_UNITS),$(BUILD)/synth/reports/asap7/$(unit)/full/synth_stat.txt)
	python3 syn/port_budget.py $(BUILD)/synth

# each unit synthesized and timed on its own, at the small size unless TN_SIZE=full,
# one at a time on two threads, summary in build/units/logs/asap7/<unit>/<size>/1_4_unit.log
UNITS     := tn_arb tn_wd tn_fl tn_sch tn_mcr tn_csr tn_ing tn_adm tn_buf tn_egr tn_qm
TN_SIZE   ?= small
UNIT_FLOW  = $(ORFS) WORK_HOME=$(CURDIR)/$(BUILD)/units NUM_CORES=2 TN_SIZE=$(TN_SIZE) TN_UNIT=$(unit)

synth-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	$(foreach unit,$(UNITS),$(UNIT_FLOW) synth && \
	  $(UNIT_FLOW) RUN_SCRIPT=$(CURDIR)/syn/report_unit.tcl RUN_LOG_NAME_STEM=1_4_unit run &&) true

# partitions through detailed route at the small size, blocks of split units on to their
# abstracts, then each split unit with its partitions as blocks
PARTITIONS ?= tn_fl tn_sch tn_egr_port tn_ing_port tn_wd tn_arb tn_egr_rel \
              tn_adm_pool tn_adm_pend tn_qm_free tn_ram_1r1w tn_mcr_grp tn_adm_queue_port \
              tn_adm_queue tn_mcr_pend tn_qm_bank tn_qm_fifo tn_csr_sch tn_csr_cnt \
              tn_csr_cfg tn_adm_ing tn_buf_bank
BLOCKS_tn_egr := tn_egr_port tn_egr_rel
BLOCKS_tn_ing := tn_ing_port
BLOCKS_tn_csr := tn_csr_cfg tn_csr_cnt tn_csr_sch
BLOCKS_tn_mcr := tn_ram_1r1w tn_mcr_grp tn_mcr_pend
BLOCKS_tn_adm := tn_adm_ing tn_adm_queue_port tn_adm_queue tn_adm_pend tn_adm_pool
BLOCKS_tn_qm  := tn_qm_bank tn_qm_fifo tn_qm_free
BLOCKS_tn_buf := tn_buf_bank
SPLIT       := tn_egr tn_ing tn_csr tn_mcr tn_adm tn_qm tn_buf
ALL_BLOCKS  := $(foreach unit,$(SPLIT),$(BLOCKS_$(unit)))
# by default a split unit runs when every one of its partitions does
SPLIT_UNITS ?= $(foreach unit,$(SPLIT),$(if $(filter-out $(PARTITIONS),$(BLOCKS_$(unit))),,$(unit)))
PNR_JOBS    ?=
LAYOUT      := $(BUILD)/units/results/asap7
PNR_CORES   ?= 2
# the flow's own steps run one at a time, because under make -j it finds no rule for the
# .sdc files that its floorplan and global route steps write beside their databases
layout_flow  = $(ORFS) -j1 WORK_HOME=$(CURDIR)/$(BUILD)/units NUM_CORES=$(PNR_CORES) TN_SIZE=small TN_UNIT=$(1) \
               $(if $(filter $(1),$(ALL_BLOCKS)),TN_BLOCK=1)
blocks_flow  = $(call layout_flow,$(1)) FLOW_VARIANT=blocks BLOCKS="$(BLOCKS_$(1))"
ROUTE_REPORT = RUN_SCRIPT=$(CURDIR)/syn/report_route.tcl RUN_LOG_NAME_STEM=5_4_layout run
PNR_STEPS    = $(addprefix pnr-,$(PARTITIONS) $(SPLIT_UNITS))

.PHONY: $(PNR_STEPS)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	$(MAKE) -k $(if $(PNR_JOBS),-j$(PNR_JOBS)) $(PNR_STEPS); status=$$?; \
	  python3 syn/pnr_table.py $(BUILD)/units $(PARTITIONS) $(addsuffix /blocks,$(SPLIT_UNITS)) \
	  && exit $$status

$(addprefix pnr-,$(PARTITIONS)): pnr-%:
	$(call layout_flow,$*) route
	$(call layout_flow,$*) $(ROUTE_REPORT)
	$(if $(filter $*,$(ALL_BLOCKS)),$(call layout_flow,$*) final generate_abstract)

# The flow looks for a block in results/asap7/<unit>_<block>/blocks and for its typ view,
# so both are links, to the partition's own run and to its WC view.
$(foreach unit,$(SPLIT_UNITS),$(eval pnr-$(unit): | $(filter $(addprefix pnr-,$(PARTITIONS)),$(addprefix pnr-,$(BLOCKS_$(unit))))))
$(addprefix pnr-,$(SPLIT_UNITS)): pnr-%:
	@for block in $(BLOCKS_$*); do \
	  for view in $$block.lef $${block}_WC.lib $${block}_BC.lib; do \
	    test -f $(LAYOUT)/$$block/small/$$view || { echo "$*: no $$view, lay out $$block first"; exit 1; }; \
	  done; \
	  ln -sfn $${block}_WC.lib $(LAYOUT)/$$block/small/$${block}_typ.lib; \
	  mkdir -p $(LAYOUT)/$*_$$block; \
	  ln -sfn ../$$block/small $(LAYOUT)/$*_$$block/blocks; \
	done
	python3 syn/block_params.py $* $(BLOCKS_$*)
	$(call blocks_flow,$*) $(CURDIR)/$(LAYOUT)/$*/blocks/clock_period.txt
	$(MAKE) $(LAYOUT)/$*/blocks/1_1_yosys_canonicalize.rtlil
	$(call blocks_flow,$*) route
	$(call blocks_flow,$*) $(ROUTE_REPORT)

# The flow's own read of the RTL stops on the parameters of the black boxes, so this
# one, which drops them, runs first. It depends on every input of the flow's, so that
# the flow finds it up to date and never reads the RTL again.
RTL_FILES := $(shell grep -v '^//' rtl/tn_top.f)
define CANONICAL_RULE
$(LAYOUT)/$(1)/blocks/1_1_yosys_canonicalize.rtlil: $(RTL_FILES) syn/block_canonicalize.tcl \
  $(LAYOUT)/$(1)/blocks/clock_period.txt $(foreach block,$(BLOCKS_$(1)),$(LAYOUT)/$(block)/small/$(block)_WC.lib)
	mkdir -p $(foreach folder,logs objects reports,$(BUILD)/units/$(folder)/asap7/$(1)/blocks)
	$(call blocks_flow,$(1)) RUN_YOSYS_ARGS="-l $(CURDIR)/$(BUILD)/units/logs/asap7/$(1)/blocks/1_1_yosys_canonicalize.log \
	  -c $(CURDIR)/syn/block_canonicalize.tcl" run-yosys
endef
$(foreach unit,$(SPLIT),$(eval $(call CANONICAL_RULE,$(unit))))

# tn_top assembled from its units mapped with their hierarchy at the small size, then reset
# from X and the broadcast test on the netlist in Icarus Verilog
GATE_TOP   := $(BUILD)/gate/top
TOP_UNITS  := tn_arb tn_wd tn_fl tn_sch tn_csr tn_mcr tn_ing tn_adm tn_egr tn_buf tn_qm
HIER_FLOW   = $(UNIT_FLOW) FLOW_VARIANT=gate SYNTH_HIERARCHICAL=1 \
              SYNTH_SLANG_ARGS=--disable-instance-caching=false
GATE_TESTS := dv/gate/run_gate.py

# The two netlist runs go one after the other, so that a run of about 3.5 GB never sits
# beside a compile of about 8 GB.
gate:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	$(foreach unit,$(TOP_UNITS),$(HIER_FLOW) synth &&) true
	mkdir -p $(GATE_TOP)
	TN_GATE_NETLIST=$(GATE_TOP)/tn_top.v \
	  TN_GATE_UNIT_NETLISTS="$(foreach unit,$(TOP_UNITS),$(BUILD)/units/results/asap7/$(unit)/gate/1_2_yosys.v)" \
	  yosys -q -l $(GATE_TOP)/yosys.log -c syn/gate_top.tcl
	python3 -m pytest -q $(GATE_TESTS)::test_reset_top_gate $(GATE_TESTS)::test_top_gate

# unit tests on the small netlists of tn_sch and tn_egr_port in Icarus Verilog,
# tn_egr_port inside a generic netlist of the rest of tn_egr
GATE_UNITS := tn_sch tn_egr_port

gate-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	$(foreach unit,$(GATE_UNITS),$(UNIT_FLOW) synth &&) true
	python3 -m pytest -q -n 2 $(GATE_TESTS)::test_reset_gate $(GATE_TESTS)::test_unit_gate

clean:
	rm -rf $(BUILD)
