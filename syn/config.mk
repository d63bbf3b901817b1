TN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM    = asap7

# TN_UNIT names one module that the flow runs in place of tn_top, at either size
TN_UNIT ?=
ifneq ($(TN_UNIT),)
export DESIGN_NAME = $(TN_UNIT)
else
export DESIGN_NAME = tn_top
endif
# the flow names the folders of BLOCKS after this before it sets its own default
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES   = $(addprefix $(TN_ROOT)/,$(shell grep -v '^//' $(TN_ROOT)/rtl/tn_top.f))
export SDC_FILE        = $(TN_ROOT)/syn/constraint.sdc
export VERILOG_DEFINES = -D TN_ASAP7

# parameters, TN_SIZE=small selects the small end of every range
TN_SIZE ?= full
export FLOW_VARIANT = $(TN_SIZE)
ifeq ($(TN_SIZE),small)
# slang ignores a parameter the top module does not have, so every unit takes
# the same list, NUM_REQ and GNT_REG set tn_arb as tn_top does
export VERILOG_TOP_PARAMS = NUM_PORTS 4 NUM_CELLS 4096 NUM_CLASSES 4 NUM_GROUPS 256 NUM_REQ 4 GNT_REG 1
# a submodule laid out on its own gets the values its parent passes it, because
# its own defaults are full-size values or those of another instance
ifeq ($(TN_UNIT),tn_qm_bank)
export VERILOG_TOP_PARAMS += ROWS 512 WIDTH 76 DEPTH 16 SEQ_W 6
endif
ifeq ($(TN_UNIT),tn_qm_fifo)
export VERILOG_TOP_PARAMS += WIDTH 68 DEPTH 32 PUSH_N 4 POP_N 4
endif
ifeq ($(TN_UNIT),tn_qm_free)
export VERILOG_TOP_PARAMS += NUM_QUEUES 16
endif
# one reference-count RAM of tn_mcr_ref, built from flops at this size
ifeq ($(TN_UNIT),tn_ram_1r1w)
export VERILOG_TOP_PARAMS += WIDTH 5 DEPTH 256 MASK_W 1 LATENCY 1
endif
else
export VERILOG_TOP_PARAMS = NUM_PORTS 16 NUM_CELLS 32768 NUM_CLASSES 8 NUM_GROUPS 4096 NUM_REQ 16 GNT_REG 1
# map each unit on its own with the single-pass area script, because abc on
# the flat netlist grew past 13 GB and ran out of memory on the build machines
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1
# slang gives every instance a module of its own unless instance caching is on, so the 16
# port blocks of tn_adm, tn_ing and tn_egr would each be mapped by abc rather than once
ifneq ($(filter $(TN_UNIT),tn_adm tn_ing tn_egr),)
export SYNTH_SLANG_ARGS = --disable-instance-caching=false
endif
endif

# synthesis
# abc can hang when the temporary folder path is long
export TMPDIR             = /tmp
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# macros behind the ram wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER       = WC
export CORNERS      = WC BC
# The flow adds the typ view of every block to ADDITIONAL_LIBS, but an abstract
# written with CORNERS has one view per corner, so each corner reads its own.
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(patsubst %_typ.lib,%_WC.lib,$(ADDITIONAL_LIBS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(patsubst %_typ.lib,%_BC.lib,$(ADDITIONAL_LIBS))

# hold is repaired to 15 ps beyond the 10 ps uncertainty of constraint.sdc, because routing
# after a repair aimed at zero left tn_fl and tn_mcr_pend up to 4.8 ps short
export HOLD_SLACK_MARGIN = 15

# floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# port delays follow the clock tree once it is built
export PRE_CTS_TCL = $(TN_ROOT)/syn/layout_io.tcl

# each regfile macro has its 210 pins on one 33.6 um edge, and with a 2 um halo
# the first pass of detailed route on tn_fl (eight macros) was left with 1,401
# violations after an hour, so tn_fl and the bank of tn_buf (three regfiles and
# eight data macros) get wider channels beside their macros and a lower cell density
ifneq ($(filter $(TN_UNIT),tn_fl tn_buf_bank),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 8 4
endif

# at 40% utilization the first pass of detailed route on tn_egr_port left 8,542
# violations after 47 minutes, with its cell flops and send mux spread over the core
ifeq ($(TN_UNIT),tn_egr_port)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# at 40% the first pass of detailed route on tn_adm_ing still had 11,545 violations at
# 80%, and tn_csr_cfg ended its first pass with 5,979
ifneq ($(filter $(TN_UNIT),tn_adm_ing tn_csr_cfg),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# a block of a split unit brings its supply up to M7, where the unit's M8 grid reaches it
TN_BLOCK ?=
ifeq ($(TN_BLOCK),1)
export PDN_TCL = $(TN_ROOT)/syn/pdn_partition.tcl
endif

# split units with their partitions as blocks
ifneq ($(BLOCKS),)
export MACRO_PLACE_HALO = 10 10
# With its five blocks packed at 40%, tn_egr had 20 um channels and global route needed its
# extra iterations to remove overflow. A quarter of the core in use leaves channels of about
# 40 um once the blocks are spread out.
export CORE_UTILIZATION = 25
# the macro placer found no balanced split of the flat netlist of tn_egr around its
# five blocks (MPL-0045), so the blocks are set in rows before it runs
export MACRO_PLACEMENT_TCL = $(TN_ROOT)/syn/place_blocks.tcl
export PDN_TCL = $(TN_ROOT)/syn/pdn_blocks.tcl
# The blocks are fixed before global placement, and its routability-driven mode counts the
# channels between them as congestion: on tn_egr it reverted to its snapshot 14 times in
# 1 hour 40 minutes with the weighted congestion still at 1.29. The unit's own cells are
# placed for wire length and timing only, and global route judges the result.
export GPL_ROUTABILITY_DRIVEN = 0
endif
