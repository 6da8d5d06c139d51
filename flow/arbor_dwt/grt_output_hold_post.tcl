# arbor-dwt, after global route (POST_GLOBAL_ROUTE_TCL): the output ports'
# minimum delay back to the constraint (grt_output_hold_pre.tcl raised it for
# this stage's hold repair), before the stage writes the SDC that routing and
# sign-off read.
set_output_delay -min $::arbor_output_min_delay -clock clk [all_outputs]
puts "arbor: output minimum delay restored to $::arbor_output_min_delay ps"
