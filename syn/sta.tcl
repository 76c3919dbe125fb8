# Slow-corner timing of a synthesized netlist (tn_top or one unit)

set out $::env(REPORT_DIR)
file mkdir $out

foreach lib $::env(WC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN)
read_sdc $::env(SDC_FILE)

# The reset tree is not buffered until placement, so recovery and removal
# checks on it say nothing yet and are left to the layout flow.
sta::set_recovery_removal_checks_enabled 0

# Path groups
set data_inputs [all_inputs -no_clocks]
set registers [all_registers]
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name in2reg -from $data_inputs -to $registers
group_path -name reg2out -from $registers -to [all_outputs]
group_path -name reg2reg -from $registers -to $registers

# Summary
set summary [open $out/timing_summary.txt w]
puts $summary [format "%-8s %12s %12s" group "setup WNS" "setup TNS"]
foreach group {reg2reg in2reg reg2out in2out} {
  set paths [find_timing_paths -path_delay max -path_group $group]
  set wns 0.0
  if {[llength $paths]} {
    set wns [get_property [lindex $paths 0] slack]
  }
  set tns 0.0
  foreach path_end [find_timing_paths -path_delay max -path_group $group \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] {
    set tns [expr {$tns + [get_property $path_end slack]}]
  }
  puts $summary [format "%-8s %12.1f %12.1f" $group $wns $tns]
}
close $summary
report_worst_slack -max -digits 1 >> $out/timing_summary.txt
report_worst_slack -min -digits 1 >> $out/timing_summary.txt

# Failing endpoints
# One line per endpoint, worst first, with the unit taken from the first
# level of the instance path and the logic depth counted as the cell
# outputs along the path.
proc unit_of {pin_name} {
  if {[regexp {^(u_[a-z_]+)[./]} $pin_name -> unit]} {
    return $unit
  }
  return top
}

set ends [find_timing_paths -path_delay max -group_path_count 2000 \
  -endpoint_path_count 1 -slack_max 0]
set rows {}
foreach path_end $ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] == "output" && ![get_property $pin is_port]} {
      incr depth
    }
  }
  set slack [get_property $path_end slack]
  set unit [unit_of $end]
  if {[unit_of $start] != $unit} {
    set unit "[unit_of $start]>$unit"
  }
  lappend rows [list $slack $unit $depth $start $end]
}
set table [open $out/failing_paths.txt w]
puts $table [format "%-9s %-14s %5s  %s -> %s" slack unit depth start end]
foreach row [lsort -real -index 0 $rows] {
  puts $table [format "%-9.1f %-14s %5d  %s -> %s" {*}$row]
}
close $table

# Worst paths in full
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out/worst_paths.txt
set wake_output [get_ports -quiet qactive_o]
if {[llength $wake_output]} {
  report_checks -path_delay max -through $wake_output -digits 1 > $out/qactive_path.txt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $out/drv_violators.txt
check_setup -verbose > $out/check_setup.txt
