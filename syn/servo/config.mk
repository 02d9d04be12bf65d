export DESIGN_NAME = tcr_servo_top
export PLATFORM    = asap7

# The synthesized netlist comes from make synth-servo (SYNTH_NETLIST_FILES is
# set by the Makefile).
export SDC_FILE = $(dir $(DESIGN_CONFIG))../tcr_servo_top.sdc

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# HOOKS
# Shared with the channel
export PRE_CTS_TCL           = $(dir $(DESIGN_CONFIG))../reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../signoff_report.tcl
