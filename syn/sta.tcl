# setup timing of the synthesized netlist at the slow corner
# usage: sta -no_init -exit syn/sta.tcl, with TND_ROOT, SYN_WORK, FLOW_HOME and
# optionally DESIGN (a unit's module, tnd_top by default) set

set root    $::env(TND_ROOT)
set work    $::env(SYN_WORK)
set platdir $::env(FLOW_HOME)/platforms/asap7
set design  [expr {[info exists ::env(DESIGN)] ? $::env(DESIGN) : "tnd_top"}]
set out     $work/reports/asap7/$design/base

# slow corner libraries, as in the flow's WC corner
foreach lib [lsort [glob $platdir/lib/NLDM/*RVT_SS_nldm_*.lib*]] {
  read_liberty $lib
}
foreach macro {fakeram7_256x256 fakeram_512x8 fakeram7_128x64 fakeram_256x64 fakeram7_256x32
               fakeregfile_32x46 fakeregfile_128x64} {
  read_liberty $platdir/lib/NLDM/$macro.lib
}

read_verilog $work/results/asap7/$design/base/1_2_yosys.v
link_design $design

# a unit run reads the same constraints for its own top
set fd [open $root/syn/constraint.sdc]
set sdc [regsub -all -line {^current_design .*$} [read $fd] "current_design $design"]
close $fd
eval $sdc

# The reset net has no buffer tree before placement, so paths from i_rst_n are
# left out of this report. They are timed again once the net is buffered.
set_false_path -from [get_ports i_rst_n]

# endpoints are data pins: register and macro inputs other than the clock, and outputs
set ends [all_registers -data_pins]
foreach macro [get_cells -hierarchical -filter "is_macro == 1"] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {![string match "*/clk" [get_full_name $pin]]} {
      lappend ends $pin
    }
  }
}
set ends [concat $ends [all_outputs]]

set fd [open $out/sta_setup.txt w]
puts $fd "STA_CORNER WC"
puts $fd "STA_PERIOD_PS [get_property [get_clocks core_clock] period]"
puts $fd "STA_EXCLUDED_FROM i_rst_n"
close $fd

report_checks -path_delay max -to $ends -group_path_count 40 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -sort_by_slack -digits 1 >> $out/sta_setup.txt
report_tns -digits 1 >> $out/sta_setup.txt
report_wns -digits 1 >> $out/sta_setup.txt
report_worst_slack -max -digits 1 >> $out/sta_setup.txt

# every failing endpoint with its startpoint, and the worst endpoints
report_checks -path_delay max -to $ends -slack_max 0 -group_path_count 200000 \
  -endpoint_path_count 1 -sort_by_slack -format summary -digits 1 > $out/sta_failing.txt
report_checks -path_delay max -to $ends -group_path_count 200 \
  -endpoint_path_count 1 -sort_by_slack -format summary -digits 1 > $out/sta_endpoints.txt

# worst slack of the endpoints in each unit instance of the top, or of the unit
# alone, over every path group, because find_timing_paths returns one path a group
# in clock order
proc worst {pins} {
  set found [find_timing_paths -path_delay max -to $pins -group_path_count 1 -sort_by_slack]
  if {$found eq {}} {
    return none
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

set units {}
if {$design eq "tnd_top"} {
  foreach cell [get_cells -filter "is_hierarchical == 1" *] {
    if {![string match "tnd_tmr_*" [get_property $cell ref_name]]} {
      lappend units $cell
    }
  }
}
set fd [open $out/sta_units.txt w]
if {$design ne "tnd_top"} {
  puts $fd "unit [string range $design 4 end] [worst $ends]"
} else {
  set inside [dict create]
  foreach pin $ends {
    set name [get_full_name $pin]
    set cut [string first / $name]
    if {$cut > 0} {
      dict lappend inside [string range $name 0 [expr {$cut - 1}]] $pin
    }
  }
  foreach unit $units {
    set name [get_full_name $unit]
    set slack none
    if {[dict exists $inside $name]} {
      set slack [worst [dict get $inside $name]]
    }
    puts $fd "unit [string range $name 2 end] $slack"
  }
}
puts $fd "UNITS_COMPLETE"
close $fd

# paths that enter a unit through its ports, worst first, one an endpoint
set boundary {}
foreach unit $units {
  foreach pin [get_pins -of_objects $unit -filter "direction == input"] {
    lappend boundary $pin
  }
}
if {$boundary eq {}} {
  set fd [open $out/sta_crossing.txt w]
  puts $fd "CROSSING_NONE"
} else {
  report_checks -path_delay max -through $boundary -group_path_count 5000 \
    -endpoint_path_count 1 -format summary -digits 1 > $out/sta_crossing.txt
  set fd [open $out/sta_crossing.txt a]
}
puts $fd "CROSSING_COMPLETE"
close $fd

# flip-flops whose name was lost in synthesis, with the registers that feed them
set fd [open $out/sta_unnamed.txt w]
foreach cell [get_cells -hierarchical *] {
  if {![regexp {(^|/)_[0-9]+_$} [get_full_name $cell]]} continue
  if {![string match "DFF*" [get_property $cell ref_name]]} continue
  set feeders {}
  foreach pin [get_fanin -to [get_pins [get_full_name $cell]/D] -flat -startpoints_only] {
    set name [get_full_name $pin]
    if {[string match "*/CLK" $name]} {
      lappend feeders [string range $name 0 end-4]
    }
  }
  puts $fd "[get_full_name $cell] | [lsort -unique $feeders]"
}
puts $fd "UNNAMED_COMPLETE"
close $fd

set fd [open $out/sta_setup.txt a]
puts $fd "STA_COMPLETE"
close $fd
