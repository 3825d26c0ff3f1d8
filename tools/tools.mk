# SIMULATOR
# Runs one test from the repository root: FILELIST TOP SEED [PLUSARGS...]
SIM_RUN := tools/sim_run.sh

# NETLIST SIMULATION
# Runs one test of a netlist with the cell models of CELL_MODELS: FILELIST TOP SEED NETLIST [PLUSARGS...]
GATE_SIM := tools/gate_sim.sh

# SYNTHESIS FRONT END
# Refuses latches, loops, undriven and multiply driven nets: LOG TOP FILELIST [DEFINES...]
ELAB := tools/elab.sh

# SYNTHESIS
# Takes its settings from SYNTH_* in the environment and writes a run record into the given folder.
SYNTH = gatesyn --run-record $(1)/run.json tools/synth.tcl

# ROUTER
# The stock OpenROAD flow runs with this in place of its OpenROAD binary.
ROUTER := $(shell command -v laypnr)

# Clock tree options of the flow (CTS_ARGS). laypnr's tree builder spends skew on timing unless -max_skew bounds
# it, and the late leaves that this gives to registers behind input ports made hold repair pile buffers onto the
# input paths until they missed setup. The other two are the flow's own defaults.
ROUTER_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -max_skew 60

# EQUIVALENCE
EQUIV := eqcheck

# Proves a routed netlist equal to its RTL: FOLDER TOP NETLIST, with the synthesis settings in SYNTH_*.
EQUIV_RUN := tools/equiv.sh
