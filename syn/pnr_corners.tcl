# Worst setup and hold slack of a routed unit at each corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# The flow extracts the routed parasitics into 6_final.spef on ASAP7. A
# missing file is an error, because estimates would hide a routing effect.
read_spef $::env(RESULTS_DIR)/6_final.spef

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -scene $corner]
  set hold [sta::worst_slack -min -scene $corner]
  puts [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
