# Timing and cell figures of a layout stage for the sign-off table, written
# as "name: value" lines to reports/lnl_<stage>.rpt

proc lnl_slack { args } {
  set paths [find_timing_paths -group_path_count 1 -sort_by_slack {*}$args]
  if { [llength $paths] == 0 } {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

# Sum over the failing endpoints, each at its worst path
proc lnl_tns { args } {
  set total 0.0
  foreach path [find_timing_paths -group_path_count 100000 -endpoint_path_count 1 \
                  -slack_max 0 {*}$args] {
    set total [expr { $total + [get_property $path slack] }]
  }
  return [format "%.1f" $total]
}

proc lnl_report { stage } {
  set lines [list "stage: $stage" "module: $::env(DESIGN_NAME)"]
  set parameters none
  if { [info exists ::env(LNL_PARAMS)] && $::env(LNL_PARAMS) ne "" } {
    set parameters $::env(LNL_PARAMS)
  }
  lappend lines "parameters: $parameters"
  set margin 0
  if { [info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne "" } {
    set margin $::env(HOLD_SLACK_MARGIN)
  }
  lappend lines "hold margin: $margin"

  # Setup and hold at both corners
  foreach scene {WC BC} {
    lappend lines "setup wns $scene: [lnl_slack -path_delay max -scenes $scene]"
    lappend lines "setup tns $scene: [lnl_tns -path_delay max -scenes $scene]"
  }
  foreach scene {BC WC} {
    lappend lines "hold wns $scene: [lnl_slack -path_delay min -scenes $scene]"
    lappend lines "hold tns $scene: [lnl_tns -path_delay min -scenes $scene]"
  }
  report_checks -path_delay max -scenes WC -fields {slew cap fanout} -group_path_count 5 \
    > $::env(REPORTS_DIR)/lnl_${stage}_setup_WC.rpt
  foreach scene {WC BC} {
    report_checks -path_delay min -scenes $scene -group_path_count 5 \
      > $::env(REPORTS_DIR)/lnl_${stage}_hold_$scene.rpt
  }

  # Counts
  set cells 0
  set macros 0
  set clock_gates 0
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if { [$master isBlock] } {
      incr macros
    } elseif { [$master getType] eq "CORE" } {
      incr cells
      if { [string match ICG* [$master getName]] } {
        incr clock_gates
      }
    }
  }
  lappend lines "cells: $cells"
  lappend lines "flops: [llength [all_registers -edge_triggered -cells]]"
  lappend lines "macros: $macros"
  lappend lines "clock gates: $clock_gates"

  # The decoder loop, between the registers that the run table names
  if { [info exists ::env(LNL_LOOP_REGS)] && $::env(LNL_LOOP_REGS) ne "" } {
    set register_names {}
    foreach cell [all_registers -cells] {
      dict set register_names [get_full_name $cell] 1
    }
    set regs {}
    foreach cell [get_cells -quiet -hierarchical $::env(LNL_LOOP_REGS)] {
      if { [dict exists $register_names [get_full_name $cell]] } {
        lappend regs $cell
      }
    }
    if { [llength $regs] == 0 } {
      lappend lines "loop: no register matches $::env(LNL_LOOP_REGS)"
    } else {
      lappend lines "loop setup WC: [lnl_slack -path_delay max -scenes WC -from $regs -to $regs]"
      report_checks -path_delay max -scenes WC -from $regs -to $regs -fields {slew cap fanout} \
        > $::env(REPORTS_DIR)/lnl_${stage}_loop.rpt
    }
  } else {
    lappend lines "loop: not in this run"
  }

  # Clock skew at each corner
  foreach {check scene} {setup WC hold BC} {
    set file $::env(REPORTS_DIR)/lnl_${stage}_skew_$scene.rpt
    report_clock_skew -$check -scenes $scene > $file
    set text [read [set channel [open $file]]]
    close $channel
    # Latency at the launching flop less that at the capturing one, without
    # the uncertainty that the report adds
    set worst none
    set pattern {([-0-9.]+) source latency[^\n]*\n\s*([-0-9.]+) target latency}
    foreach {- source target} [regexp -all -inline $pattern $text] {
      set skew [expr { abs($source + $target) }]
      if { $worst eq "none" || $skew > $worst } {
        set worst [format %.1f $skew]
      }
    }
    if { $worst eq "none" && [llength [all_registers -edge_triggered -cells]] == 0 } {
      set worst "no flops"
    }
    lappend lines "clock skew $scene: $worst"
  }

  set channel [open $::env(REPORTS_DIR)/lnl_$stage.rpt w]
  puts $channel [join $lines "\n"]
  close $channel
  puts [join $lines "\n"]
}
