# ARGUMENTS
# top sdc netlist slack_file threads file_list, then -lib FILE and -dont_use PATTERN
lassign $argv top sdc netlist slack_file threads file_list
set libs {}
set dont_use {}
foreach {option value} [lrange $argv 6 end] {
  switch -- $option {
    -lib { lappend libs $value }
    -dont_use { lappend dont_use $value }
    default { error "unknown word $option" }
  }
}

# FILE LISTS
# Paths in a list count from the current folder, as with -f on the command line.
proc list_sources {list_file} {
  set sources {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      lappend sources {*}[list_sources [lindex $line 1]]
    } else {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

# DESIGN
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
foreach pattern $dont_use {
  set_dont_use $pattern
}
set_design_rules -same_polarity
read_rtl -top $top {*}[list_sources $file_list]
read_sdc $sdc

# Synthesis spends every picosecond that the clock leaves on area, so it is
# aimed at 95 % of the period. The slack it reports stays against the full
# period, and the 5 % are left for layout.
set_layout_estimate -figures {aim 0.95}

synthesize
write_netlist $netlist
report_cell_usage
report_estimate -path_count 4
report_checks -path_count 40 -format end

# WORST SLACK BY INSTANCE
# Each register data pin and output port counts for the instance of the top
# that holds its endpoint; registers of the top itself count as "top", and
# output ports as "ports".
set worst [dict create]
set where [dict create]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set name [get_full_name $pin]
  if {[get_property $pin is_port]} {
    set instance ports
  } elseif {[regexp {^(\\?[A-Za-z_][A-Za-z0-9_$]*)\.} $name -> first]} {
    set instance $first
  } else {
    set instance top
  }
  if {![dict exists $worst $instance] || $slack < [dict get $worst $instance]} {
    dict set worst $instance $slack
    dict set where $instance $name
  }
}

set channel [open $slack_file w]
foreach instance [lsort [dict keys $worst]] {
  puts $channel [format "instance %-12s worst slack %8.1f ps at %s" $instance \
      [dict get $worst $instance] [dict get $where $instance]]
}
close $channel
