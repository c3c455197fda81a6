# OpenROAD-flow-scripts settings for kestrel_replay on ASAP7 (run with make pnr BLOCK=replay from the repository root).
export PLATFORM            = asap7
export DESIGN_NAME         = kestrel_replay
export DESIGN_NICKNAME     = kestrel_replay
export SYNTH_HDL_FRONTEND  = slang
# The file list also names the project's simulation model of the SRAM macro; synthesis takes the macro from its
# LEF and Liberty instead, so the model is left out here.
export VERILOG_FILES       = $(shell sed -n 's|^\(rtl/.*\.sv\)$$|$(KM_ROOT)/\1|p' $(KM_ROOT)/rtl/replay/files.f \
                               | grep -v '/rtl/model/')
export SDC_FILE            = $(KM_ROOT)/syn/replay/constraints.sdc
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
# Hold repair after global routing aimed at the SRAM macro's inputs, as for the monitor (reason in the script).
# A global HOLD_SLACK_MARGIN of 20 ps at clock-tree synthesis was tried and stopped at the buffer limit (4,081
# hold buffers, the macro's 128 data inputs still -31 ps), so clock-tree repair keeps the default zero margin.
export PRE_GLOBAL_ROUTE_TCL  = $(KM_ROOT)/syn/ram_hold_margin.tcl
export POST_GLOBAL_ROUTE_TCL = $(KM_ROOT)/syn/ram_hold_margin.tcl
# Asynchronous input groups for make pnr_report (name:port patterns): the response pins and the trigger.
export KM_ASYNC_GROUPS     = dut_pins:i_dut_pins* trig_in:i_trig_in
# Clock-tree repair with a larger hold-buffer budget for the port hold checks (reason in the script).
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL          = $(KM_ROOT)/syn/cts_repair.tcl
