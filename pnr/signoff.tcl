# Worst setup and hold slack at each corner, and the signal nets left
# without wires, of a finished unit. Lines start with "signoff".
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "signoff %s setup %.1f" $corner $setup]
  puts [format "signoff %s hold %.1f" $corner $hold]
}

# A net with two or more pins and no wire was not routed
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signoff unrouted $unrouted"
