export DESIGN_NAME = hm_dpc_top
export DESIGN_NICKNAME = hm_dpc_top
export PLATFORM = asap7

HM_SYN_DIR := $(dir $(DESIGN_CONFIG))
HM_ROOT := $(abspath $(HM_SYN_DIR)..)

# NETLIST AND CONSTRAINTS
# The flow starts from the netlist of make synth-dpc, so its own synthesis
# step only copies it. The reset input gets its delays before clock tree
# synthesis, as for Harmattan-MPM.
export SYNTH_NETLIST_FILES = $(HM_ROOT)/build/dpc_synth/hm_dpc_top.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(HM_SYN_DIR)hm_dpc_top.sdc
export PRE_CTS_TCL = $(HM_SYN_DIR)reset_timing.tcl

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100
