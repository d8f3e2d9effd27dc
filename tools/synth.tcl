# -----------------------------------------------------------------------------
# synth.tcl
# Synthesis and timing reports of one top
# -----------------------------------------------------------------------------

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------

# Every word is key=value. The keys lib, dont_use, param (NAME=VALUE),
# blackbox and keep_net may repeat. The keys stages (folder) and ref (file) are
# optional and serve the equivalence check: registers then keep the polarity
# of the source, the inner stages are written, and the reference is written
# beside them. keep_net names nets that must stay in the netlist by their
# names, for a simulation that reads them.
set options [dict create lib {} dont_use {} param {} blackbox {} keep_net {}]
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    puts stderr "synth.tcl: word without a key: $word"
    exit 2
  }
  if {$key in {lib dont_use param blackbox keep_net}} {
    dict lappend options $key $value
  } else {
    dict set options $key $value
  }
}

foreach key {top list out sdc threads} {
  if {![dict exists $options $key]} {
    puts stderr "synth.tcl: missing $key="
    exit 2
  }
}

set top     [dict get $options top]
set out_dir [dict get $options out]
file mkdir $out_dir

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------

# Paths in the list count from the list's own folder. Lines hold one file,
# and // starts a comment.
proc read_file_list {list_path} {
  set base    [file dirname [file normalize $list_path]]
  set channel [open $list_path r]
  set text    [read $channel]
  close $channel

  set files {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      puts stderr "synth.tcl: option in file list not handled: $line"
      exit 2
    }
    lappend files [file join $base $line]
  }
  return $files
}

set sources [read_file_list [dict get $options list]]

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------

set_thread_count [dict get $options threads]

# The first library sets the units, so the standard cells come first.
foreach library [dict get $options lib] {
  read_liberty $library
}
if {[llength [dict get $options dont_use]] > 0} {
  set_dont_use [dict get $options dont_use]
}

set rtl_options [list -top $top]
foreach parameter [dict get $options param] {
  lappend rtl_options -parameter $parameter
}
foreach module [dict get $options blackbox] {
  lappend rtl_options -blackbox $module
}
read_rtl {*}$rtl_options {*}$sources
set_reset_inputs i_rst_n

if {[llength [dict get $options keep_net]] > 0} {
  link_design
  foreach pattern [dict get $options keep_net] {
    set nets [get_nets $pattern]
    if {[llength $nets] == 0} {
      puts stderr "synth.tcl: no net named $pattern"
      exit 2
    }
    set_dont_touch $nets
  }
}

set synth_options {}
if {[dict exists $options stages]} {
  set_design_rules -same_polarity
  lappend synth_options -stages [dict get $options stages]
}

read_sdc [dict get $options sdc]

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

synthesize {*}$synth_options

write_netlist [file join $out_dir $top.v]

if {[dict exists $options ref]} {
  write_reference -findings [dict get $options ref].found [dict get $options ref]
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

report_results
report_estimate -path_count 3
report_worst_slack -max -as_given
report_tns -max -as_given
report_design_area
report_memories
report_check_types -max_slew -max_capacitance -max_fanout -violators
report_checks -path_count 3 -as_given -format full
report_checks -path_count 50 -as_given -format end
report_cell_usage
