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

.PHONY: all lint lint-verilator lint-verilator-sva lint-slang lint-slang-sva elab test coverage mutants mutants-ci linkerr-200k formal model fabric clean units synth synth-units pnr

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

# UNIT TESTBENCHES
# dv/tb/NAME/tb.f lists the sources of testbench NAME_tb, checkers included.
$(BUILD)/tb/%/sim: dv/tb/%/tb.f $(shell cat $(RTL_F) $(SVA_F)) $(wildcard dv/tb/*/*.sv)
	mkdir -p $(@D)
	$(VERILATOR_SIM) --main --timing -Mdir $(@D)/obj -f $(SIM_F) -f dv/tb/$*/tb.f \
		--top-module $*_tb -o ../sim >$(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
	$(call CXX_MAKE,$(@D)/obj,V$*_tb) >>$(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

units: $(patsubst dv/tb/%/tb.f,$(BUILD)/tb/%/sim,$(wildcard dv/tb/*/tb.f))

# TOP-LEVEL HARNESS
# Every C++ file of dv/fabric but the self-test, with the monitors and the access list.
FABRIC_SRC := $(filter-out dv/fabric/selftest.cpp,$(wildcard dv/fabric/*.cpp))
FABRIC_SV := $(wildcard dv/fabric/*.sv) $(wildcard dv/fabric/*.vlt)
FABRIC_CFLAGS ?= -std=c++17
obj/pc_fabric: $(shell cat $(RTL_F) $(SVA_F) $(SIM_F)) $(FABRIC_SRC) $(FABRIC_SV) $(wildcard dv/fabric/*.h)
	mkdir -p obj $(BUILD)/fabric
	$(VERILATOR_SIM) -CFLAGS "$(FABRIC_CFLAGS)" -CFLAGS -I$(CURDIR)/include -CFLAGS -I$(CURDIR)/dv/fabric \
		-Mdir $(BUILD)/fabric/obj -f $(RTL_F) -f $(SVA_F) -f $(SIM_F) $(FABRIC_SV) --top-module pc_switch \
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
mutants:
	python3 dv/mutants/run.py --jobs $(NPROC)

# Rows marked ci in the share column
mutants-ci:
	python3 dv/mutants/run.py --jobs $(NPROC) --share ci

# SYNTHESIS AND LAYOUT (outside CI)
# Each layout block takes four cores, so pnr runs without -j.
PNR_BLOCKS ?= pc_lrx pc_ltx pc_fc pc_xbar pc_notify pc_ras pc_csr pc_cbuf_out pc_alloc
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

# FOUR-STATE RUN OF A UNIT TESTBENCH
sim4-%:
	$(call SIM4_CMD,$*,$(or $(SEED),1))

# FORMAL PROOFS
formal:
	dv/formal/run.sh $(BUILD)/formal

# PROTOCOL MODELS (outside CI)
model:
	dv/model/run.sh

clean:
	rm -rf $(BUILD) obj
