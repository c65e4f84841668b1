# Commands of the team's synthesis, simulation and equivalence tools.
# The Makefile includes this file; nothing outside tools/ names these tools.

GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck

# ELABORATION CHECK
# Refuses latches, combinational loops, undriven and multiply driven nets on the whole design.
# The SRAM macro models are read as trusted sources and kept as boxes.
ELAB_CMD = $(GATESYN) lint --top pc_switch --rules chip --no-latches --check-all \
	--ours dv/sram/macros.v -f rtl/pc_switch.f

# UNIT TESTBENCH IN FOUR-STATE SIMULATION
# $(1): testbench name, $(2): seed
SIM4_CMD = $(POPPY) sim -f dv/tb/$(1)/tb.f -f dv/sim.f --top $(1)_tb --seed $(2) +seed=$(2)

TOOL_VERSIONS_CMD = $(GATESYN) --version; $(POPPY) --version 2>&1 | head -1; $(EQCHECK) --version 2>&1 | head -1
