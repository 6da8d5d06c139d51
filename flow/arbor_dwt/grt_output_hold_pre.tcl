# arbor-dwt, before global route (PRE_GLOBAL_ROUTE_TCL): raise the output
# ports' hold requirement for the stage's hold repair only. That repair times
# wires and a clock tree estimated from the global routes; the extracted
# routed tree reaches this block's flops earlier, and only paths between a
# flop and a port see that in full (internal paths shift at both ends).
# The first layout with minimum port delays lost up to 46 ps there: pix_ready
# was repaired to +25 ps and signed off at -21.41 ps at the fast corner. So
# this repair aims OUTPUT_HOLD_ROUTE_MARGIN above the constraint at the
# outputs; grt_output_hold_post.tcl restores the constraint before the stage
# writes its SDC, so routing and sign-off time every port as constrained.
set ::arbor_output_hold_route_margin 60

# The constraint's own figures, read from constraint.sdc so the two cannot
# drift apart; a missing figure stops the flow.
set arbor_sdc_file [file join [file dirname [info script]] constraint.sdc]
set arbor_sdc_channel [open $arbor_sdc_file]
set arbor_sdc_text [read $arbor_sdc_channel]
close $arbor_sdc_channel
foreach arbor_name {receiver_clock_latency receiver_hold} {
  if { ![regexp "\nset $arbor_name (\[0-9.\]+)" $arbor_sdc_text -> arbor_value] } {
    error "grt_output_hold_pre: no '$arbor_name' in $arbor_sdc_file"
  }
  set ::arbor_$arbor_name $arbor_value
}
set ::arbor_output_min_delay [expr {-($::arbor_receiver_clock_latency + $::arbor_receiver_hold)}]

puts "arbor: output minimum delay $::arbor_output_min_delay ps, repaired as\
  [expr {$::arbor_output_min_delay - $::arbor_output_hold_route_margin}] ps in this stage"
set_output_delay -min [expr {$::arbor_output_min_delay - $::arbor_output_hold_route_margin}] \
  -clock clk [all_outputs]
