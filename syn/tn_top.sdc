# Timing constraints for tn_top and for each unit laid out alone (times in ps)

set clk_period 2080
set io_max 620
set in_min 100
set out_min 0

# Clock
# Jitter and margin take 50 ps of setup. After CTS the skew is computed, so
# hold keeps only 10 ps for variation. With 50 ps on hold as well, flop to
# register-file paths (50 ps hold time) failed by up to 32 ps after CTS in
# tn_sqf and asked for a hold buffer on most macro pins.
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Scan mode is static in function
set test_mode [get_ports -quiet test_en_i]
if {[llength $test_mode]} {
  set_case_analysis 0 $test_mode
}

# Port delays
# The PCIe controller, the back end, the buffer and the firmware bus all
# run on clk and take 30% of the period on their side. The minimum input
# delay stands for their clock-to-output.
# The peers hang on the same clock tree as our flops, so every port delay
# refers to the clock at one of our flops (the first clock pin by name). clk
# carries 250 ps of source latency for the tree above the unit, which stands
# for the tree before CTS and adds to the unit's own tree after it. A virtual
# clock with one fixed latency cannot stand for both a 120 ps tree (tn_ctl,
# whose outputs failed hold by 130 ps) and a 460 ps one (tn_hif, whose inputs
# into macros failed by 120 ps).
set io_latency 250
set_clock_latency -source $io_latency [get_clocks clk]
set io_ref_pin [get_pins [lindex [lsort [lmap pin [all_registers -clock_pins] {get_full_name $pin}]] 0]]

# The gated clocks that tn_pwr hands to the other units (gclk_o) are
# clocks, so they take no output delay. Timed as data, their hold failed
# by 1 ps against the reference flop, which they feed.
set data_inputs [all_inputs -no_clocks]
set data_outputs [get_ports [lsearch -all -inline -not -glob [lmap port [all_outputs] {get_name $port}] gclk_o*]]
set_input_delay -max $io_max -clock clk -reference_pin $io_ref_pin $data_inputs
set_input_delay -min $in_min -clock clk -reference_pin $io_ref_pin $data_inputs
set_output_delay -max $io_max -clock clk -reference_pin $io_ref_pin $data_outputs
set_output_delay -min $out_min -clock clk -reference_pin $io_ref_pin $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Wake path to qactive_o
# The bus valids, FLR and the MSI-X bits reach qactive_o through gates only,
# so the power controller sees a wake while our clock is stopped. It samples
# qactive_o through its own synchronizer, so the path has no clock relation
# and we bound our part of it instead of timing it against clk. The port
# delays still count on this path, so the bound is our 500 ps plus both.
# -ignore_clock_latency leaves the source latency of clk at the launch, so
# the bound counts it too.
set wake_inputs [get_ports -quiet {
  s_axil_awvalid_i s_axil_arvalid_i apb_psel_i bus_wake_i flr_req_i msix_en_i msix_fmask_i
}]
set wake_output [get_ports -quiet qactive_o]
if {[llength $wake_output]} {
  set_max_delay -ignore_clock_latency [expr {$io_latency + $io_max + 500 + $io_max}] -from $wake_inputs -to $wake_output
  set_min_delay -ignore_clock_latency 0 -from $wake_inputs -to $wake_output
}
