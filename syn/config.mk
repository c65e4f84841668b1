# Layout of one block on IHP SG13G2 from its synthesized netlist.
# DESIGN_NAME picks the block. Units share pc_unit.sdc, and the switch has pc_switch.sdc.
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= pc_fc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(SYN_DIR)/../build/syn/$(DESIGN_NAME)/$(DESIGN_NAME).v
export SDC_FILE = $(SYN_DIR)/$(if $(filter pc_switch,$(DESIGN_NAME)),pc_switch,pc_unit).sdc

# CORNERS
export CORNERS = slow fast

# SRAM MACROS
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = $(foreach size,256x8 256x16 256x32 512x8 512x16 512x32,RM_IHPSG13_2P_$(size)_c2_bm_bist)

export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export PDN_TCL = $(SYN_DIR)/pdn.tcl

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 20 20

# The allocator and crossbar have thousands of ports, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The crossbar's 3,278 port bits on neighbouring tracks left 2,235 router violations, every
# one at the die edge, where the vias of two neighbouring pins collide. Its pins sit two tracks
# apart on a die that is sized for them rather than for its cells.
ifeq ($(DESIGN_NAME),pc_xbar)
export CORE_UTILIZATION = 30
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# The allocator's 5,614 pins on neighbouring tracks left 1,826 router violations, all at the
# die edge as for the crossbar. Two tracks apart they need a perimeter of 5,390 um, which a
# core at 40% utilization does not give, so its core is sized for the pins.
ifeq ($(DESIGN_NAME),pc_alloc)
export CORE_UTILIZATION = 32
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# Fill cells only, because the decap cells break rule M1.b of the DRC deck.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# TIMING REPAIR
# Hold is repaired to 0.2 ns above zero, so that routed parasitics do not turn it negative.
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.0
export TNS_END_PERCENT = 100

# The input queues' cell-link macro feeds the chain check's tag read through the link decoder,
# a path that repair to a margin of 0.1 ns still left 0.012 ns short at the slow corner after
# routing. Their repair aims 0.2 ns above zero, as for the input cell buffer alone.
ifeq ($(DESIGN_NAME),pc_inq)
export SETUP_SLACK_MARGIN = 0.2
endif

# Repair to a margin of zero left the output queues 0.060 ns short at the slow corner after
# routing, from the input beat.eop into the flag rows of their cell buffer.
ifeq ($(DESIGN_NAME),pc_outq)
export SETUP_SLACK_MARGIN = 0.2
endif

export NUM_CORES ?= 4

# CELL BUFFERS
# At 40% the input buffer's core is 2.2 mm wide and its clock tree 14 levels deep, up to
# 2.4 ns late at the slow corner. Every input that reaches a register directly then needs
# about 2 ns of hold delay, which pushed the enqueue paths past the clock. A smaller core and
# wider sink clusters shorten the tree. With repair aimed 0.2 ns above zero, the hold delay
# later put on the write row's path into the data macros left it 0.31 ns short at the slow
# corner, so setup repair aims 0.4 ns above zero.
ifeq ($(DESIGN_NICKNAME),pc_cbuf_in)
export CORE_UTILIZATION = 55
export CTS_CLUSTER_SIZE = 30
export CTS_CLUSTER_DIAMETER = 150
export SETUP_SLACK_MARGIN = 0.4
endif

# The output buffer met the clock after global routing and lost 0.48 ns to the detours of
# detailed routing between the macros, on the path from the cell-link macro to the tag read.
# Repair aims above zero to leave room for that.
ifeq ($(DESIGN_NICKNAME),pc_cbuf_out)
export CORE_UTILIZATION = 55
export SETUP_SLACK_MARGIN = 0.4
endif

# WHOLE SWITCH
# The placer's timing and routability passes time and route the whole million-cell netlist at
# every step. The switch is placed without them, to keep global placement within the memory
# of a shared machine, and the repair after global routing is skipped for the same reason.
# The optimization pass after legalization is skipped as well, because the machine ran out of
# free memory during it while the layout held 5.4 GB.
ifeq ($(DESIGN_NAME),pc_switch)
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
export SKIP_INCREMENTAL_REPAIR = 1
export ENABLE_DPO = 0
endif
