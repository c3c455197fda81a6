# OpenROAD-flow-scripts settings for kestrel_romread on ASAP7 (run with make pnr BLOCK=romread from the
# repository root).
export PLATFORM            = asap7
export DESIGN_NAME         = kestrel_romread
export DESIGN_NICKNAME     = kestrel_romread
export SYNTH_HDL_FRONTEND  = slang
export VERILOG_FILES       = $(shell sed -n 's|^\(rtl/.*\.sv\)$$|$(KM_ROOT)/\1|p' $(KM_ROOT)/rtl/romread/files.f)
export SDC_FILE            = $(KM_ROOT)/syn/romread/constraints.sdc
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES)
# A few thousand cells and no macro: a moderate utilization leaves the router room at the register file's
# read multiplexer, where most of the wiring is.
export CORE_UTILIZATION    = 45
export PLACE_DENSITY       = 0.60
# Hold repair at clock-tree synthesis aims 20 ps above zero: without a margin it closed at +0.1 ps at the fast
# corner (placement parasitics), which routed parasitics can take below zero. A margin only asks for more
# repair; no path is relaxed.
export HOLD_SLACK_MARGIN   = 20
# Asynchronous input groups for make pnr_report (name:port patterns): the ROM data pins, one bus.
export KM_ASYNC_GROUPS     = rom_data:i_rom_data*
# Clock-tree repair with a larger hold-buffer budget for the port hold checks (reason in the script).
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL          = $(KM_ROOT)/syn/cts_repair.tcl
