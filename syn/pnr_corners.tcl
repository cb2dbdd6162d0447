# worst setup and hold slack of the routed design at each corner of the flow
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack_corner [sta::find_corner $corner] max]
  set hold [sta::worst_slack_corner [sta::find_corner $corner] min]
  puts [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
