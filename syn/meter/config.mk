# OpenROAD-flow-scripts settings for kestrel_meter on ASAP7 (run with make pnr BLOCK=meter from the repository root).
export PLATFORM            = asap7
export DESIGN_NAME         = kestrel_meter
export DESIGN_NICKNAME     = kestrel_meter
export SYNTH_HDL_FRONTEND  = slang
# The file list less the simulation model of the record memory macro (the macro itself is a black box here).
export VERILOG_FILES       = $(shell sed -n '/^rtl\/model\//d; s|^\(rtl/.*\.sv\)$$|$(KM_ROOT)/\1|p' \
                               $(KM_ROOT)/rtl/meter/files.f)
export SDC_FILE            = $(KM_ROOT)/syn/meter/constraints.sdc
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The record store: one 64 x 256 single-port memory macro (meter_ram_1rw).
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO    = 2 2
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
# Hold repair at clock-tree synthesis aims 10 ps above zero: without a margin it stopped at -0.1 ps on two
# flop-to-flop paths at the fast corner. A margin only asks for more repair; no path is relaxed.
export HOLD_SLACK_MARGIN   = 10
# Asynchronous input groups for make pnr_report (name:port patterns): the oscillator inputs, one line.
export KM_ASYNC_GROUPS     = osc:i_osc*
# Clock-tree repair with a larger hold-buffer budget for the port hold checks (reason in the script).
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL          = $(KM_ROOT)/syn/cts_repair.tcl
