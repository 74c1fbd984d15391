# OpenSTA timing and area report of a synthesized or routed Popayan-BB netlist
#
# Environment: PPY_LIBS (liberty files of one corner), PPY_NETLIST, PPY_TOP,
# PPY_SDC, PPY_REPORT, PPY_DETAILS (full path listings), PPY_TITLE (first
# report line), PPY_STAGE (synth or layout) and, after layout, PPY_SPEF.

proc env_or_fail {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta.tcl: $name is not set"
    exit 1
  }
  return $::env($name)
}

set libs [env_or_fail PPY_LIBS]
set netlist [env_or_fail PPY_NETLIST]
set top [env_or_fail PPY_TOP]
set sdc [env_or_fail PPY_SDC]
set report_file [env_or_fail PPY_REPORT]
set details_file [env_or_fail PPY_DETAILS]
set title [env_or_fail PPY_TITLE]
set stage [env_or_fail PPY_STAGE]
set path_count 20

# Design
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# Before placement the resets drive thousands of asynchronous pins without a
# buffer tree, so recovery and removal are meaningless there and only data
# pins are timed. After layout the reset trees exist and are timed.
if {$stage eq "synth"} {
  set sta_recovery_removal_checks_enabled 0
} else {
  set sta_recovery_removal_checks_enabled 1
  set_propagated_clock [all_clocks]
  read_spef [env_or_fail PPY_SPEF]
}

proc clock_name {path_end} {
  set clock [get_property $path_end endpoint_clock]
  if {$clock eq "NULL" || $clock eq ""} {
    return "-"
  }
  return [get_name $clock]
}

# Cells between the launch point and the capture pin
proc logic_depth {path_end} {
  set start_instance ""
  set depth 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set name [get_full_name $pin]
    if {$first} {
      set start_instance [string range $name 0 [string last / $name]]
      set first 0
      continue
    }
    if {[get_property $pin direction] eq "output" &&
        [string range $name 0 [string last / $name]] ne $start_instance} {
      incr depth
    }
  }
  return $depth
}

set out [open $report_file w]
puts $out $title
puts $out ""

# Constraint coverage
puts $out "== Constraint checks"
with_output_to_variable check_text {
  check_setup -verbose
}
set check_text [string trim $check_text]
if {$check_text eq ""} {
  puts $out "check_setup: no unclocked register, unconstrained endpoint, missing port delay or loop"
} else {
  puts $out $check_text
}
puts $out ""

# Setup per clock
puts $out "== Worst setup slack per clock"
puts $out [format "%-10s %10s %14s %18s %14s" clock period_ps worst_slack_ps failing_endpoints tns_ps]
set failing_total 0
foreach clock [all_clocks] {
  set name [get_name $clock]
  set period [get_property $clock period]
  set worst ""
  set failing 0
  set tns 0.0
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                      -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max 0 \
                      -sort_by_slack] {
    if {[clock_name $path_end] ne $name} {
      continue
    }
    incr failing
    set tns [expr {$tns + [get_property $path_end slack]}]
  }
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack] {
    set slack [get_property $path_end slack]
    if {[clock_name $path_end] eq $name && ($worst eq "" || $slack < $worst)} {
      set worst [format %.1f $slack]
    }
  }
  if {$worst eq ""} {
    set worst "no_path"
  }
  incr failing_total $failing
  puts $out [format "%-10s %10.1f %14s %18d %14.1f" $name $period $worst $failing $tns]
}
puts $out ""

# Worst paths
puts $out "== Worst $path_count setup paths"
puts $out [format "%4s %9s %-9s %5s  %s" rank slack_ps clock depth "startpoint -> endpoint"]
set worst_paths [find_timing_paths -path_delay max -group_path_count $path_count \
                   -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
set worst_paths [lrange $worst_paths 0 [expr {$path_count - 1}]]
set rank 0
foreach path_end $worst_paths {
  incr rank
  puts $out [format "%4d %9.1f %-9s %5d  %s -> %s" $rank [get_property $path_end slack] \
               [clock_name $path_end] [logic_depth $path_end] \
               [get_full_name [get_property $path_end startpoint]] \
               [get_full_name [get_property $path_end endpoint]]]
}
puts $out ""

# Crossing bounds of the SDC, and any path between two clocks outside them
puts $out "== Clock domain crossing bounds"
set crossing_failures 0
if {[llength [all_clocks]] < 2} {
  puts $out "one clock, no crossing"
} elseif {![info exists crossing_bounds] || [llength $crossing_bounds] == 0} {
  puts $out "two clocks but no crossing bound in the SDC"
  incr crossing_failures
} else {
  puts $out [format "%-14s %9s %9s %14s  %s" bound bound_ps endpoints worst_slack_ps endpoint]
  foreach bound $crossing_bounds {
    lassign $bound name delay from to
    set path_ends [find_timing_paths -path_delay max -from $from -to $to -group_path_count 100000 \
                     -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
    if {[llength $path_ends] == 0} {
      puts $out [format "%-14s %9.1f %9d %14s  %s" $name $delay 0 no_path -]
      incr crossing_failures
      continue
    }
    set worst [lindex $path_ends 0]
    puts $out [format "%-14s %9.1f %9d %14.1f  %s" $name $delay [llength $path_ends] \
                 [get_property $worst slack] [get_full_name [get_property $worst endpoint]]]
  }
  set outside 0
  foreach launch [all_clocks] {
    foreach capture [all_clocks] {
      if {$launch eq $capture} {
        continue
      }
      foreach {kind check} {max setup min hold} {
        foreach path_end [find_timing_paths -path_delay $kind -from $launch -to $capture \
                            -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
          if {![$path_end is_path_delay]} {
            incr outside
            puts $out [format "outside the bounds (%s): %s -> %s, %s -> %s" $check \
                         [get_name $launch] [get_name $capture] \
                         [get_full_name [get_property $path_end startpoint]] \
                         [get_full_name [get_property $path_end endpoint]]]
          }
        }
      }
    }
  }
  if {$outside == 0} {
    puts $out "no timed path between the clocks outside the bounds"
  }
  incr crossing_failures $outside
}
puts $out ""

# Hold
puts $out "== Worst hold slack"
set hold_failing 0
foreach path_end [find_timing_paths -path_delay min -group_path_count 1 -sort_by_slack] {
  set slack [get_property $path_end slack]
  if {$slack < 0} {
    incr hold_failing
  }
  puts $out [format "%-10s %9.1f  %s -> %s" [clock_name $path_end] $slack \
               [get_full_name [get_property $path_end startpoint]] \
               [get_full_name [get_property $path_end endpoint]]]
}
if {$stage eq "synth"} {
  puts $out "Hold is listed for information only, because clocks are ideal and no hold buffers exist before layout."
}
puts $out ""

# Area per top-level instance
puts $out "== Cells and area per unit instance"
puts $out [format "%-16s %9s %12s %7s" instance cells area_um2 macros]
array set unit_cells {}
array set unit_area {}
array set unit_macros {}
foreach cell [get_cells -hierarchical *] {
  set lib_cell [lindex [get_lib_cells -quiet -of_objects $cell] 0]
  if {$lib_cell eq "" || $lib_cell eq "NULL"} {
    continue
  }
  set name [get_full_name $cell]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? $top : [string range $name 0 [expr {$slash - 1}]]}]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
    set unit_macros($unit) 0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + [get_property $lib_cell area]}]
  if {[string match fake* [get_name $lib_cell]]} {
    incr unit_macros($unit)
  }
}
set total_cells 0
set total_area 0.0
foreach unit [lsort [array names unit_cells]] {
  puts $out [format "%-16s %9d %12.1f %7d" $unit $unit_cells($unit) $unit_area($unit) $unit_macros($unit)]
  incr total_cells $unit_cells($unit)
  set total_area [expr {$total_area + $unit_area($unit)}]
}
puts $out [format "%-16s %9d %12.1f" total $total_cells $total_area]
close $out

# Full listings of the worst paths, for tracing them back to the RTL
set details [open $details_file w]
puts $details $title
close $details
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout net} -digits 1 >> $details_file

if {$crossing_failures > 0} {
  puts "sta: a crossing bound times no path or a path between the clocks is outside the bounds"
  exit 2
}
if {$failing_total > 0} {
  puts "sta: $failing_total endpoints fail setup"
  exit 2
}
if {$stage ne "synth" && $hold_failing > 0} {
  puts "sta: hold fails"
  exit 2
}
exit 0
