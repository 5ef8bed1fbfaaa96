# team tools behind the neutral names that the Makefile uses

# simulator: cocotb runs, judged by results.xml and their replay
SIM ?= compiled
SIM_RUN = $(PYTHON) tools/cocotb_run.py --sim $(SIM)

# elaboration with chip rules: latches, loops, undriven and multiply driven nets
ELAB_CHECK = gatesyn lint --rules chip --no-latches

# synthesis of one unit: tools/synth.sh UNIT LANES OUTDIR
SYNTH_UNIT = SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_SDC="$(SDC)" SYNTH_THREADS="$(SYNTH_THREADS)" \
	bash tools/synth.sh

# layout: synthesis at the layout size, then the stock flow on the router
PNR_SYNTH = $(SYNTH_UNIT)
PNR_FLOW_VARS = OPENROAD_EXE=$(shell command -v laypnr)

# versions for tools/README.rst
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# equivalence of a netlist with the RTL: tools/equiv.sh UNIT LANES NETLIST STAGES OUTDIR SOURCES...
EQUIV_THREADS ?= $(JOBS)
EQUIV_WALL ?= 1800
EQUIV_MEM_GB ?=
EQUIV_UNIT = EQUIV_LIBS="$(SYNTH_LIBS)" EQUIV_PHYSICAL_CELLS="$(PNR_PHYSICAL_CELLS)" \
	EQUIV_THREADS="$(EQUIV_THREADS)" EQUIV_WALL="$(EQUIV_WALL)" EQUIV_MEM_GB="$(EQUIV_MEM_GB)" \
	bash tools/equiv.sh

# gate-level run of a plain testbench: tools/gate_sim.sh STIMULUS OUTPUT SOURCES...
GATE_MEM_GB ?= 4
GATE_SIM = GATE_MEM_GB="$(GATE_MEM_GB)" bash tools/gate_sim.sh
