export DESIGN_NAME = tcr_retry_top
export PLATFORM    = asap7

# The synthesized netlist comes from make synth (SYNTH_NETLIST_FILES is set
# by the Makefile).
export SDC_FILE = $(dir $(DESIGN_CONFIG))../tcr_retry_top.sdc

# MACROS
# Two slot RAMs of one shape
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib

# The fake macros have no layout, so their GDS cells stay empty.
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2

# CORNERS
# The macro has a single Liberty view, which both corners use.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# HOOKS
# Shared with the channel
export PRE_CTS_TCL           = $(dir $(DESIGN_CONFIG))../reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../signoff_report.tcl
