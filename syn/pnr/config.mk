# DESIGN
# DESIGN_NAME and SYNTH_NETLIST_FILES come from the make call, one unit at a time.
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))dvr_pnr.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The lane's banks are register-file macros. Their Liberty view has a single corner, so it
# times both. The flow places them with its own macro placer, as no placement file is given.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# HOLD
# Hold is repaired to 10 ps past zero. With no margin the lane's fast-corner hold ended at
# -0.9 ps, and with 20 ps the repair of the cross-lane port stopped at its buffer limit.
export HOLD_SLACK_MARGIN = 10

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# HOOKS
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
