# OpenROAD-flow-scripts settings for kestrel_match on ASAP7 (run with make pnr from the repository root).
export PLATFORM            = asap7
export DESIGN_NAME         = kestrel_match
export DESIGN_NICKNAME     = kestrel_match
export SYNTH_HDL_FRONTEND  = slang
export VERILOG_FILES       = $(shell sed -n 's|^\(rtl/.*\.sv\)$$|$(KM_ROOT)/\1|p' $(KM_ROOT)/rtl/rtl.f)
export SDC_FILE            = $(KM_ROOT)/syn/constraints.sdc
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export MACRO_PLACE_HALO    = 2 2
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
# Hold repair after global routing aimed at the SRAM macro's inputs (reason in the script).
export PRE_GLOBAL_ROUTE_TCL  = $(KM_ROOT)/syn/ram_hold_margin.tcl
export POST_GLOBAL_ROUTE_TCL = $(KM_ROOT)/syn/ram_hold_margin.tcl
# Asynchronous input groups for make pnr_report (name:port patterns): each side's bus, and the trigger input.
export KM_ASYNC_GROUPS     = side_a:i_a_bus_clk,i_a_pins* side_b:i_b_bus_clk,i_b_pins* trig_in:i_trig_in
# Clock-tree repair with a larger hold-buffer budget for the port hold checks (reason in the script).
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL          = $(KM_ROOT)/syn/cts_repair.tcl
