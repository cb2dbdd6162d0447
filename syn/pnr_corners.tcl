# worst setup and hold slack of the routed design at each corner of the flow
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# parasitics extracted from the routing at the finish step
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "no parasitics: $spef is missing"
  exit 1
}
read_spef $spef

# signal and clock nets with two or more pins, and those of them without a wire
set connected 0
set open {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  incr connected
  if {[$net getWire] eq "NULL"} {
    lappend open [$net getName]
  }
}
puts "nets connected $connected unrouted [llength $open]"
foreach name [lrange $open 0 19] {
  puts "unrouted net $name"
}

proc worst {corner delay} {
  set found [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
  if {$found eq {}} {
    puts "corner $corner has no $delay path"
    exit 1
  }
  return [sta::format_time [[lindex $found 0] slack] 1]
}

foreach corner $::env(CORNERS) {
  puts "corner $corner setup [worst $corner max] hold [worst $corner min]"
}

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
      -format summary -digits 1
  }
}
