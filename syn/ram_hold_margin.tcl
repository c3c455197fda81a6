# Hold repair aimed at the SRAM macro's inputs, sourced twice in the global-route step: before the post-route
# repair it raises the hold uncertainty on the macro's clock pin to 80 ps (the clock's is 50 ps), after it
# removes that again, before the step writes its SDC, so every check from there on uses the SDC as written.
# The macro's inputs have a 50 ps library hold time, and detailed routing after this last repair cost up to
# 15 ps there; a global hold margin would buffer every flop-to-flop path and ran out of buffers.
set ram_clock_pins [get_pins -of_objects [get_cells -hierarchical -filter "ref_name == fakeram_256x128"] \
  -filter "name == clk"]
if {[llength $ram_clock_pins] == 0} { error "ram_hold_margin: no fakeram_256x128 clock pin found" }
if {![info exists ::km_ram_hold_margin_set]} {
  set_clock_uncertainty -hold 80 $ram_clock_pins
  set ::km_ram_hold_margin_set 1
  puts "ram_hold_margin: hold uncertainty 80 ps on [llength $ram_clock_pins] macro clock pin(s) for the repair"
} else {
  unset_clock_uncertainty -hold $ram_clock_pins
  unset ::km_ram_hold_margin_set
  puts "ram_hold_margin: macro clock pin back to the clock's uncertainty"
}
