# OpenROAD-flow-scripts settings for kestrel_sig on ASAP7 (run with make pnr BLOCK=sig from the repository root).
export PLATFORM            = asap7
export DESIGN_NAME         = kestrel_sig
export DESIGN_NICKNAME     = kestrel_sig
export SYNTH_HDL_FRONTEND  = slang
export VERILOG_FILES       = $(shell sed -n 's|^\(rtl/.*\.sv\)$$|$(KM_ROOT)/\1|p' $(KM_ROOT)/rtl/sig/files.f)
export SDC_FILE            = $(KM_ROOT)/syn/sig/constraints.sdc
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
# Hold repair at clock-tree synthesis aims 20 ps above zero: without a margin the routed parasitics left ten
# flop-to-flop paths of the front-end shift registers up to -7.9 ps at the fast corner. A margin only asks for
# more repair; no path is relaxed.
export HOLD_SLACK_MARGIN   = 20
# Asynchronous input groups for make pnr_report (name:port patterns): the probe bus, one group.
export KM_ASYNC_GROUPS     = probe:i_sa_*
# Clock-tree repair with a larger hold-buffer budget for the port hold checks (reason in the script).
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL          = $(KM_ROOT)/syn/cts_repair.tcl
