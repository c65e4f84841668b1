# Palmchat-SW build, lint and test targets.

SHELL := /bin/bash
NPROC ?= 2
BUILD ?= build

include tools/tools.mk

RTL_F := rtl/pc_switch.f
SVA_F := rtl/pc_sva.f
SIM_F := dv/sim.f

VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_SIM := $(VERILATOR) --cc --exe --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique --output-groups 0

# C++ optimization of the testbenches and the harness. The set-up code that runs once is
# compiled without optimization, because it is 40% of the harness C++.
SIM_OPT ?= -O1
SIM_OPT_SLOW ?= -O0

# The generated C++ is compiled by a recursive make, so that every testbench and the harness
# share the job slots of the calling make -j. Command-line settings of this make are not passed
# on, because they would override the generated makefile's own variables.
CXX_MAKE = +$(MAKE) MAKEOVERRIDES= -s -C $(1) -f $(2).mk OPT_FAST="$(SIM_OPT)" OPT_GLOBAL="$(SIM_OPT)" \
	OPT_SLOW="$(SIM_OPT_SLOW)"

# Every C++ compile goes through the object cache of the mutant runner. A mutant build then
# compiles only the files that its fault changed and takes the rest from this build.
export OBJCACHE ?= python3 $(CURDIR)/dv/mutants/run.py --compile
export MUTANT_OBJECT_CACHE ?= $(CURDIR)/$(BUILD)/objects

.PHONY: all lint lint-verilator lint-verilator-sva lint-slang lint-slang-sva elab test coverage mutants linkerr-200k formal model fabric clean units synth synth-units pnr \
	layout-table gls sim4-switch gls-switch

all: lint elab test

# LINT
# Each build is checked with and without the bound checkers, four independent runs for make -j.
lint: lint-verilator lint-verilator-sva lint-slang lint-slang-sva

lint-verilator:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) -f $(SIM_F) --top-module pc_switch

lint-verilator-sva:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) -f $(SVA_F) -f $(SIM_F) --top-module pc_switch

lint-slang:
	$(SLANG) -q -f $(RTL_F) -f $(SIM_F) --top pc_switch

lint-slang-sva:
	$(SLANG) -q -f $(RTL_F) -f $(SVA_F) -f $(SIM_F) --top pc_switch

# ELABORATION
elab:
	$(ELAB_CMD)

# RAM FAULT INJECTION
# dv/fault/fault.f binds a fault module into every RAM wrapper of a testbench build. It flips
# the bits of a flop array through VPI, so those builds open the arrays to VPI.
FAULT_F := dv/fault/fault.f
FAULT_VLT := dv/fault/pc_ram_2p_fault.vlt
FAULT_SRC := $(FAULT_F) $(FAULT_VLT) $(shell cat $(FAULT_F))
fault_options = $(if $(shell grep -x -e '-f $(FAULT_F)' $(1)),--vpi $(FAULT_VLT))

# UNIT TESTBENCHES
# dv/tb/NAME/tb.f lists the sources of testbench NAME_tb, checkers included. The data-flow
# optimizer is off in these builds. Its temporaries are numbered across the whole model, so a
# one-line mutant renumbers them, changes the model header and compiles every file again.
# Every testbench shares the main loop of dv/tb/main.cpp, which seeds the initial state.
$(BUILD)/tb/%/sim: dv/tb/%/tb.f $(shell cat $(RTL_F) $(SVA_F) $(SIM_F)) $(wildcard dv/tb/*/*.sv) dv/tb/main.cpp $(FAULT_SRC)
	mkdir -p $(@D)
	$(VERILATOR_SIM) $(call fault_options,dv/tb/$*/tb.f) -fno-dfg --timing -Mdir $(@D)/obj \
		-CFLAGS -DPC_TB_TOP=V$*_tb dv/tb/main.cpp -f $(SIM_F) -f dv/tb/$*/tb.f \
		--top-module $*_tb -o ../sim >$(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
	$(call CXX_MAKE,$(@D)/obj,V$*_tb) >>$(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

units: $(patsubst dv/tb/%/tb.f,$(BUILD)/tb/%/sim,$(wildcard dv/tb/*/tb.f))

# The output-queue testbench inlines its tasks into its initial process, one 7.5 MB function
# whose file takes more than two minutes of CPU at -O1 and about 30 s at -O0.
$(BUILD)/tb/outq/sim: SIM_OPT = -O0

# TOP-LEVEL HARNESS
# Every C++ file of dv/fabric but the self-test, with the monitors and the access list.
FABRIC_SRC := $(filter-out dv/fabric/selftest.cpp,$(wildcard dv/fabric/*.cpp))
FABRIC_SV := $(wildcard dv/fabric/*.sv) $(wildcard dv/fabric/*.vlt)
FABRIC_CFLAGS ?= -std=c++17
obj/pc_fabric: $(shell cat $(RTL_F) $(SVA_F) $(SIM_F)) $(FABRIC_SRC) $(FABRIC_SV) $(wildcard dv/fabric/*.h) $(FAULT_SRC)
	mkdir -p obj $(BUILD)/fabric
	$(VERILATOR_SIM) --vpi -CFLAGS "$(FABRIC_CFLAGS)" -CFLAGS -I$(CURDIR)/include -CFLAGS -I$(CURDIR)/dv/fabric \
		-Mdir $(BUILD)/fabric/obj -f $(RTL_F) -f $(SVA_F) -f $(SIM_F) $(FAULT_VLT) -f $(FAULT_F) $(FABRIC_SV) \
		--top-module pc_switch \
		$(FABRIC_SRC) -o pc_fabric >$(BUILD)/fabric/build.log 2>&1 \
		|| (tail -40 $(BUILD)/fabric/build.log; exit 1)
	$(call CXX_MAKE,$(BUILD)/fabric/obj,Vpc_switch) >>$(BUILD)/fabric/build.log 2>&1 \
		|| (tail -40 $(BUILD)/fabric/build.log; exit 1)
	cp $(BUILD)/fabric/obj/pc_fabric obj/pc_fabric

obj/fabric_selftest: dv/fabric/proto.cpp dv/fabric/link.cpp dv/fabric/model.cpp dv/fabric/selftest.cpp $(wildcard dv/fabric/*.h)
	mkdir -p obj
	g++ -std=c++17 -O2 -Wall -Idv/fabric $(filter %.cpp,$^) -o $@

fabric: obj/pc_fabric obj/fabric_selftest

# TESTS
test: units fabric
	dv/run_tests.sh dv/tests.list

# The full link-error target, too long for CI
linkerr-200k: obj/pc_fabric
	./obj/pc_fabric --topo leaf4spine2 --scenario linkerr --packets 200000 --seed 4

# COVERAGE
# Builds a copy of the tree with line and branch coverage and runs the whole test list on it.
coverage:
	NPROC=$(NPROC) dv/coverage/run.sh $(BUILD)/coverage

# MUTANTS
# Each row of dv/mutants/table.tsv is applied to a copy of the tree and run against its test.
MUTANT_OPTIONS ?=
mutants:
	python3 dv/mutants/run.py --jobs $(NPROC) $(MUTANT_OPTIONS)

# SYNTHESIS AND LAYOUT (outside CI)
# A unit alone is given the port budgets that it has inside the switch.
block_sdc = syn/$(if $(filter pc_switch,$(1)),pc_switch,pc_unit).sdc

# Each layout block takes NPROC cores, so pnr runs without -j. The switch is laid out unit by
# unit, because flat it holds over a million cells.
PNR_BLOCKS ?= pc_lrx pc_ltx pc_fc pc_inq pc_outq pc_cbuf_in pc_cbuf_out pc_alloc pc_xbar \
	pc_notify pc_ras pc_csr
synth:
	$(call SYNTH_CMD,pc_switch)

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

synth-%:
	$(call SYNTH_CMD,$*)

pnr: $(addprefix pnr-,$(PNR_BLOCKS))

pnr-%:
	$(call SYNTH_CMD,$*)
	$(call PNR_CMD,$*)
	$(call EQUIV_CMD,$*)

# Lays out the netlist of the last synthesis as it is, also one that missed the clock.
layout-%:
	$(call PNR_CMD,$*)
	$(call EQUIV_CMD,$*)

# Proves the last layout of a block equal, also one that missed the clock, which layout-%
# leaves unproved.
equiv-%:
	$(call EQUIV_CMD,$*)

# Writes the layout table of doc/implementation.rst from the reports of the blocks laid out.
layout-table:
	python3 syn/layout_table.py $(BUILD)/syn doc/implementation.rst $(or $(LAYOUT_BLOCKS),$(PNR_BLOCKS))

# The PDK's own DRC deck on the GDS of one layout. The deck runs NPROC parts at once, each on
# one thread, because its thread count defaults to every core of the machine. DRC_ARGS passes
# more options to the deck, such as --table=NAME once for each rule table of a partial run.
DRC_DECK := $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech/drc/run_drc.py
DRC_ARGS ?=
drc-%:
	rm -rf $(BUILD)/syn/drc/$*
	python3 $(DRC_DECK) --path=$(BUILD)/syn/pnr/$*/results/ihp-sg13g2/$*/base/6_final.gds \
		--topcell=$(call synth_top,$*) --run_dir=$(BUILD)/syn/drc/$* --mp=$(NPROC) --density_thr=1 $(DRC_ARGS) \
		>$(BUILD)/syn/drc-$*.log 2>&1 || (tail -20 $(BUILD)/syn/drc-$*.log; python3 syn/drc_count.py $(BUILD)/syn/drc/$*; exit 1)
	tail -5 $(BUILD)/syn/drc-$*.log

# FOUR-STATE RUN OF A UNIT TESTBENCH
sim4-%:
	$(call SIM4_CMD,$*,$(or $(SEED),1)) $(SIM4_ARGS)

# GATE-LEVEL SIMULATION FROM X
# The netlist of a unit runs under the unit's own testbench with the kit's cell models, from
# unknown values, once for each PORT that the testbench gives it. The wrapper fails the run
# if a register with a reset is unknown after reset or a control output is ever unknown.
GLS_UNITS := pc_fc pc_lrx pc_ltx pc_alloc pc_xbar pc_notify pc_ras pc_csr
GLS_TB_pc_fc := fc
GLS_PORTS_pc_fc := 0 1
GLS_TB_pc_lrx := link
GLS_PORTS_pc_lrx := 2 5
GLS_TB_pc_ltx := link
GLS_PORTS_pc_ltx := 2 5
GLS_TB_pc_notify := notify
GLS_TB_pc_ras := csr
GLS_TB_pc_alloc := alloc
GLS_TB_pc_xbar := xbar
GLS_TB_pc_csr := csr

gls_ports = $(or $(GLS_PORTS_$(1)),none)
gls_netlists = $(foreach port,$(call gls_ports,$(1)),$(BUILD)/gls/$(1)/$(port)/$(1).v$(if $(filter none,$(port)),,:$(port)))

gls: $(addprefix gls-,$(GLS_UNITS))

gls-%:
	rm -rf $(BUILD)/gls/$*
	$(foreach port,$(call gls_ports,$*),{ $(call GLS_SYNTH_CMD,$*,$(port)); } &&) true
	python3 dv/gls/wrap.py rtl/$*.sv $(BUILD)/gls/$*/$*_gate.sv $(call gls_netlists,$*)
	grep -v -x -e rtl/$*.sv -e rtl/sva/$*_chk.sv dv/tb/$(GLS_TB_$*)/tb.f >$(BUILD)/gls/$*/tb.f
	echo $(BUILD)/gls/$*/$*_gate.sv >>$(BUILD)/gls/$*/tb.f
	$(call GLS_CMD,$(GLS_TB_$*),$(BUILD)/gls/$*/tb.f) >$(BUILD)/gls/$*/sim.log 2>&1 \
		|| (grep -v warning $(BUILD)/gls/$*/sim.log | head -20; exit 1)
	tail -2 $(BUILD)/gls/$*/sim.log

# WHOLE SWITCH FROM X
# dv/gls/switch_tb.sv drives the switch ports with the endnodes of the top-level harness
# through a DPI shim, so the same testbench runs on the RTL and on the switch netlist.
SWITCH_TB := dv/gls/switch_tb.sv dv/gls/switch_partner.cpp dv/fabric/proto.cpp dv/fabric/link.cpp \
	dv/fabric/model.cpp
SWITCH_TB_INCLUDES := dv/fabric include
SWITCH_PACKETS ?= 400

sim4-switch:
	mkdir -p $(BUILD)/gls/switch-rtl
	$(call SWITCH_SIM_CMD,-f $(RTL_F) -f $(SVA_F),$(or $(SEED),1),+packets=$(SWITCH_PACKETS)) \
		>$(BUILD)/gls/switch-rtl/sim.log 2>&1 || (grep -v warning $(BUILD)/gls/switch-rtl/sim.log | tail -30; exit 1)
	tail -4 $(BUILD)/gls/switch-rtl/sim.log

$(BUILD)/gls/pc_switch/none/pc_switch.v: $(shell cat $(RTL_F)) syn/pc_switch.sdc
	$(call GLS_SYNTH_CMD,pc_switch,none)

$(BUILD)/gls/pc_switch/pc_switch_gate.sv: $(BUILD)/gls/pc_switch/none/pc_switch.v dv/gls/wrap.py
	python3 dv/gls/wrap.py rtl/pc_switch.sv $@ $<

gls-switch: $(BUILD)/gls/pc_switch/pc_switch_gate.sv
	echo rtl/pc_pkg.sv >$(BUILD)/gls/pc_switch/tb.f
	echo $(BUILD)/gls/pc_switch/pc_switch_gate.sv >>$(BUILD)/gls/pc_switch/tb.f
	$(call SWITCH_GLS_CMD,$(BUILD)/gls/pc_switch/tb.f,$(or $(SEED),1),+packets=$(SWITCH_PACKETS)) \
		>$(BUILD)/gls/pc_switch/sim.log 2>&1 || (grep -v warning $(BUILD)/gls/pc_switch/sim.log | tail -30; exit 1)
	tail -4 $(BUILD)/gls/pc_switch/sim.log

# FORMAL PROOFS
formal:
	dv/formal/run.sh $(BUILD)/formal

# PROTOCOL MODELS (outside CI)
model:
	dv/model/run.sh

clean:
	rm -rf $(BUILD) obj
