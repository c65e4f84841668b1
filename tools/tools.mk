# Commands of the team's synthesis, layout, simulation and equivalence tools.
# The Makefile includes this file; nothing outside tools/ names these tools.

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck
PDK_ROOT ?= /opt/pdk
FLOW_HOME ?= /opt/orfs/flow
export PDK_ROOT FLOW_HOME

SRAM_MACROS := $(foreach size,256x8 256x16 256x32 512x8 512x16 512x32,RM_IHPSG13_2P_$(size)_c2_bm_bist)

# ELABORATION CHECK
# Refuses latches, combinational loops, undriven and multiply driven nets on the whole design.
# The SRAM macro models are read as trusted sources and the macros stay black boxes, because
# the models hold simulation-only code (random start values) that the check would refuse.
ELAB_CMD = $(GATESYN) lint --top pc_switch --rules chip --no-latches --check-all \
	$(addprefix --ours ,$(wildcard dv/sram/*.sv)) $(addprefix --blackbox ,$(SRAM_MACROS)) \
	-f $(RTL_F)

# SYNTHESIS
# A block is the top or a unit. pc_cbuf is built with the parameters of each of its two uses.
SYNTH_UNITS := pc_lrx pc_ltx pc_fc pc_inq pc_outq pc_alloc pc_xbar pc_notify pc_ras pc_csr \
	pc_cbuf_in pc_cbuf_out
SYNTH_TOP_pc_cbuf_in := pc_cbuf
SYNTH_TOP_pc_cbuf_out := pc_cbuf
SYNTH_PARAMETERS_pc_cbuf_in := CELLS=256 NQ=12 UNIT=3
SYNTH_PARAMETERS_pc_cbuf_out := CELLS=128 NQ=5 UNIT=4
# The RAS block as the switch instantiates it, with the discard channels of every input and output
SYNTH_PARAMETERS_pc_ras := NERR=58

synth_top = $(or $(SYNTH_TOP_$(1)),$(1))
synth_dir = $(BUILD)/syn/$(1)

# $(1): block
# gatesyn only warns (SDC-002) where an SDC command fails, so the run fails on that warning.
SYNTH_CMD = mkdir -p $(call synth_dir,$(1)) && SYNTH_THREADS=$(NPROC) SDC_FILE=$(call block_sdc,$(1)) \
	$(GATESYN) tools/synth.tcl $(call synth_top,$(1)) $(RTL_F) $(call synth_dir,$(1)) \
	$(SYNTH_PARAMETERS_$(1)) >$(call synth_dir,$(1))/synth.log 2>&1 \
	|| (grep -v SV-276 $(call synth_dir,$(1))/synth.log | tail -20; exit 1); \
	! grep -h 'SDC-002' $(call synth_dir,$(1))/synth.log || exit 1; \
	grep -h 'FLOW-040' $(call synth_dir,$(1))/synth.log; \
	! grep -q 'FLOW-040.*is missed' $(call synth_dir,$(1))/synth.log

# LAYOUT AND EQUIVALENCE
# $(1): block, synthesized first by SYNTH_CMD
PNR_CMD = PNR_CORES=$(NPROC) LAYPNR=$(LAYPNR) tools/layout.sh $(1) $(call synth_top,$(1)) \
	$(call synth_dir,$(1))/$(call synth_top,$(1)).v $(BUILD)/syn/pnr/$(1)

EQUIV_CMD = EQCHECK_THREADS=$(NPROC) tools/eqcheck.sh $(call synth_top,$(1)) \
	$(call synth_dir,$(1))/$(call synth_top,$(1)).v \
	$(BUILD)/syn/pnr/$(1)/results/ihp-sg13g2/$(1)/base/6_final.v $(call synth_dir,$(1))/stages \
	$(BUILD)/syn/equiv/$(1) $(RTL_F) $(SYNTH_PARAMETERS_$(1))

# GATE-LEVEL SIMULATION
# $(1): unit, $(2): value of its PORT parameter or none. The netlist is simulated whether or
# not it meets the clock, so the timing verdict is not checked here.
GLS_SYNTH_CMD = mkdir -p $(BUILD)/gls/$(1)/$(2) && SYNTH_THREADS=$(NPROC) SDC_FILE=$(call block_sdc,$(1)) \
	$(GATESYN) tools/synth.tcl $(1) $(RTL_F) $(BUILD)/gls/$(1)/$(2) $(if $(filter none,$(2)),,PORT=$(2)) \
	>$(BUILD)/gls/$(1)/$(2)/synth.log 2>&1 || (grep -v SV-276 $(BUILD)/gls/$(1)/$(2)/synth.log | tail -20; exit 1)

# $(1): testbench name, $(2): its file list with the wrapped netlists
GLS_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_CMD = $(POPPY) sim -f $(2) -f dv/sim.f -v $(GLS_CELLS)/sg13g2_stdcell.v -v $(GLS_CELLS)/sg13g2_udp.v \
	-nospecify --top $(1)_tb --seed 1 +seed=1

# WHOLE-SWITCH TESTBENCH
# $(1): file list options of the switch, $(2): seed, $(3): plusargs
SWITCH_SIM_CMD = $(POPPY) sim $(1) -f dv/sim.f $(SWITCH_TB) $(addprefix --c-include ,$(SWITCH_TB_INCLUDES)) \
	--top switch_tb --seed $(2) +seed=$(2) $(3)

# $(1): file list of the wrapped switch netlist, $(2): seed, $(3): plusargs
SWITCH_GLS_CMD = $(call SWITCH_SIM_CMD,-f $(1) -v $(GLS_CELLS)/sg13g2_stdcell.v -v $(GLS_CELLS)/sg13g2_udp.v \
	-nospecify,$(2),$(3))

# UNIT TESTBENCH IN FOUR-STATE SIMULATION
# $(1): testbench name, $(2): seed
SIM4_CMD = $(POPPY) sim -f dv/tb/$(1)/tb.f -f dv/sim.f --top $(1)_tb --seed $(2) +seed=$(2)

TOOL_VERSIONS_CMD = $(GATESYN) --version; $(LAYPNR) -version 2>&1 | head -1; \
	$(POPPY) --version 2>&1 | head -1; $(EQCHECK) --version 2>&1 | head -1
