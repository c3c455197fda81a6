# OpenROAD-flow-scripts settings for kestrel_busdec on ASAP7 (run with make pnr BLOCK=busdec from the repository
# root).
export PLATFORM            = asap7
export DESIGN_NAME         = kestrel_busdec
export DESIGN_NICKNAME     = kestrel_busdec
export SYNTH_HDL_FRONTEND  = slang
# The file list also names the project's simulation model of the SRAM macro; synthesis takes the macro from its
# LEF and Liberty instead, so the model is left out here.
export VERILOG_FILES       = $(shell sed -n 's|^\(rtl/.*\.sv\)$$|$(KM_ROOT)/\1|p' $(KM_ROOT)/rtl/busdec/files.f \
                               | grep -v '/rtl/model/')
export SDC_FILE            = $(KM_ROOT)/syn/busdec/constraints.sdc
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The record FIFO is one fakeram_256x128 macro behind km_ram_1rw.
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export MACRO_PLACE_HALO    = 2 2
# The logic is small beside the macro: at the monitor's 40 % the core came out lower (85 um) than the macro with
# its halo (88 um) and macro placement failed, so the utilization is lower here.
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.55
# Hold repair at clock-tree synthesis aims 20 ps above zero: without a margin it closed at -0.2 ps at the fast
# corner (one synchronizer flop, placement parasitics). A margin only asks for more repair; no path is relaxed.
export HOLD_SLACK_MARGIN   = 20
# Hold repair after global routing aimed at the SRAM macro's inputs, as for the monitor (reason in the script).
export PRE_GLOBAL_ROUTE_TCL  = $(KM_ROOT)/syn/ram_hold_margin.tcl
export POST_GLOBAL_ROUTE_TCL = $(KM_ROOT)/syn/ram_hold_margin.tcl
# Asynchronous input groups for make pnr_report (name:port patterns): the Z80's pins, one bus.
export KM_ASYNC_GROUPS     = z80:i_z80_*
# Clock-tree repair with a larger hold-buffer budget for the port hold checks (reason in the script).
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL          = $(KM_ROOT)/syn/cts_repair.tcl
