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

# every path group at once, because find_timing_paths returns one path a group in
# clock order and the port paths are not in the first group
proc worst {corner delay} {
  set found [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack]
  if {$found eq {}} {
    puts "corner $corner has no $delay path"
    exit 1
  }
  set slack {}
  foreach path $found {
    set value [$path slack]
    if {$slack eq {} || $value < $slack} {
      set slack $value
    }
  }
  return [sta::format_time $slack 1]
}

# insertion delay of the clock tree, rise to rise, which the port delays start from
proc tree {corner} {
  sta::with_output_to_variable text [list report_clock_latency -scenes $corner -digits 1]
  if {![regexp {rise -> rise.*?\n\s*(-?[\d.]+)\s+(-?[\d.]+)\s+latency} $text -> early late]} {
    puts "corner $corner has no clock latency"
    exit 1
  }
  return "$early $late"
}

foreach corner $::env(CORNERS) {
  puts "corner $corner setup [worst $corner max] hold [worst $corner min] tree [tree $corner]"
}

foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner -digits 1
}

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts "paths $corner $delay"
    report_checks -path_delay $delay -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
      -sort_by_slack -format summary -digits 1
  }
}
puts "paths end"
