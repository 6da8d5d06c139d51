# Sign-off timing of the finished layout at both corners: setup and hold
# at the slow corner (WC) and at the fast one (BC), on the routed database
# with the extracted parasitics. The flow's own reports give the worst slack
# over all corners together; this names the corner of each figure, and the
# worst hold slack of the paths that start or end at the ports. Run by
# `make pnr-check` through the flow's `run` target, so that the flow's
# settings (corners, Liberty files, results folder) are those of the layout.

source $::env(SCRIPTS_DIR)/load.tcl

# SIGNOFF_STAGE selects an earlier database for a trial run (its parasitics
# are then estimated from the global routes or the placement, or left out
# before placement); sign-off is 6_final.
if { [info exists ::env(SIGNOFF_STAGE)] && $::env(SIGNOFF_STAGE) ne "" } {
  set stage $::env(SIGNOFF_STAGE)
} else {
  set stage 6_final
}
foreach needed [list $stage.odb $stage.sdc] {
  if { ![file exists $::env(RESULTS_DIR)/$needed] } {
    error "signoff: missing $::env(RESULTS_DIR)/$needed"
  }
}
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/$stage.spef
if { [file exists $spef] } {
  read_spef $spef
  set parasitics "extracted ($stage.spef)"
} elseif { $stage eq "6_final" } {
  error "signoff: missing $spef (no extracted parasitics)"
} elseif { [string match {5_*} $stage] } {
  estimate_parasitics -global_routing
  set parasitics "estimated from global routes"
} elseif { [string match {[34]_*} $stage] } {
  estimate_parasitics -placement
  set parasitics "estimated from placement"
} else {
  set parasitics "none (wire load of the pins only)"
}

set report $::env(REPORTS_DIR)/6_signoff_corners.rpt
set out [open $report w]
puts $out "signoff stage $stage"
puts $out "signoff parasitics $parasitics"
puts $out "signoff clock [get_full_name [get_clocks clk]] period [get_property [get_clocks clk] period]"
puts $out "signoff routed [design_is_routed]"
close $out

# Constraint completeness: every input and output port with its delay, every
# endpoint constrained, no combinational loop. check_setup prints nothing
# when all hold; its warnings go into the report between the two markers.
set out [open $report a]
puts $out "signoff check_setup begin"
close $out
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay -no_clock \
  -loops -multiple_clock >> $report
set out [open $report a]
puts $out "signoff check_setup end"
close $out

# One line per check and corner: slack in ps, startpoint and endpoint of the
# worst path, then the full reports of the five worst paths. Hold includes
# the removal checks of the asynchronous reset pins. All four are signed off.
proc signoff_line { label delay scene args } {
  global report
  set worst [lindex [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack \
    -group_path_count 1 {*}$args] 0]
  set out [open $report a]
  if { $worst eq "" } {
    puts $out "signoff $label none"
  } else {
    set start [get_full_name [[[$worst path] start_path] pin]]
    set end [get_full_name [$worst pin]]
    # Slack in the Liberty time unit of the standard cells (ps).
    puts $out [format "signoff %s slack %s start %s end %s" $label \
      [sta::format_time [$worst slack] 2] $start $end]
  }
  close $out
  return $worst
}

foreach {scene delay check} {WC max setup WC min hold BC max setup BC min hold} {
  if { [signoff_line "$check $scene" $delay $scene] ne "" } {
    report_checks -path_delay $delay -scenes $scene -group_path_count 5 -sort_by_slack \
      -fields {slew cap input net fanout} -format full_clock_expanded >> $report
  }
}

# The worst hold slack of each port group at each corner: from the inputs
# other than the reset, to the outputs, and from the reset (its release, a
# removal check). These are part of the figures above, named apart because
# the port delays' minimum figures set them.
set reset_port [get_ports rst_n]
set other_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [get_full_name $port] ne "rst_n" } {
    lappend other_inputs $port
  }
}
foreach scene {WC BC} {
  signoff_line "hold $scene inputs" min $scene -from $other_inputs
  signoff_line "hold $scene outputs" min $scene -to [all_outputs]
  signoff_line "hold $scene reset" min $scene -from $reset_port
}
puts "signoff: wrote $report"
