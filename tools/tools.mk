# COMMANDS ON PATH
TOOL_COMMANDS := poppy gatesyn laypnr eqcheck

# SIMULATOR
# SIM_INIT starts the design from random two-state values, and the runner adds
# SIM_INIT_MODULE once for every module of rtl/. Modules that a testbench does
# not instantiate are ignored, and the testbench itself keeps four states.
SIM := poppy sim
SIM_ELAB := poppy elab
SIM_INIT := --two-state=random:{seed}
SIM_INIT_MODULE := --two-state-module {module}

# SYNTHESIS
SYNTH := gatesyn tools/synth.tcl
SYNTH_CHECK := tools/synth_check.sh

# ELABORATION CHECK
# --rules chip refuses undriven and multiply driven nets and loops, and
# --portable repeats those checks on logic that no output reads.
ELAB := gatesyn lint --rules chip --portable --no-latches

# ROUTER
# The flow checks that OPENROAD_EXE is an executable path. ROUTE_CHECK checks
# the wiring of the routed design that ROUTED_DB names.
PNR_EXE := $(shell command -v laypnr)
ROUTE_CHECK := laypnr -exit tools/route_check.tcl

# EQUIVALENCE
EQUIV := tools/equiv.sh

# NETLIST SIMULATION
NETLIST_SIM := tools/netlist_sim.sh
