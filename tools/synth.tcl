# ============================================================================
# synth.tcl : gatesyn synthesis of one build at the slow corner
# ============================================================================

# ============================================================================
# Arguments
# ============================================================================
array set opt {
  threads     1
  parameters  {}
  macro_libs  {}
  lefs        {}
  dont_use    {}
  tie_high    {}
  tie_low     {}
  port_buffer {}
  reset       {}
  units       {}
  stages      {}
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: expected NAME=VALUE, got '$word'"
  }
  set opt($name) $value
}
foreach name {top files sdc out libs} {
  if {![info exists opt($name)] || [string trim $opt($name)] eq ""} {
    error "synth.tcl: $name= is missing"
  }
}

set out [file normalize $opt(out)]
file mkdir $out

# ============================================================================
# File list
# ============================================================================
# Paths in the list count from its own folder, as with -F
proc read_file_list {list} {
  set base [file dirname [file normalize $list]]
  set channel [open $list r]
  set files {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[file pathtype $line] eq "relative"} {
      set line [file join $base $line]
    }
    lappend files $line
  }
  close $channel
  return $files
}

set sources [read_file_list $opt(files)]

# ============================================================================
# Libraries
# ============================================================================
# Standard cells first, because the first Liberty file sets the units (ps)
set_thread_count $opt(threads)
read_liberty {*}$opt(libs) {*}$opt(macro_libs)
if {[llength $opt(dont_use)]} {
  set_dont_use -quiet $opt(dont_use)
}
if {[llength $opt(lefs)]} {
  read_lef {*}$opt(lefs)
}

if {$opt(tie_high) ne "" && $opt(tie_low) ne ""} {
  set_tie_cells -high $opt(tie_high) -low $opt(tie_low) -per_port
}
if {$opt(port_buffer) ne ""} {
  set_port_buffer $opt(port_buffer)
}

# ============================================================================
# Design
# ============================================================================
set rtl_args [list -top $opt(top)]
foreach parameter $opt(parameters) {
  lappend rtl_args -parameter $parameter
}
read_rtl {*}$rtl_args {*}$sources
if {$opt(reset) ne ""} {
  set_reset_inputs $opt(reset)
}

# Registers hold the source value, never its complement, for the equivalence check
set_design_rules -same_polarity

read_sdc $opt(sdc)

# gatesyn stops where its own layout estimate meets the clock. That estimate
# counts nets to many register pins as buffered by layout, and static timing
# of the netlist then found such nets unbuffered and paths up to 80 ps late.
# Buffer trees are therefore built in synthesis from 16 pins on, and paths
# between registers are derated by 5% in the estimate.
set_layout_estimate -figures {derate 0.05 pin_trees 16}

# ============================================================================
# Synthesis
# ============================================================================
# Inner stages guide the equivalence check and leave the netlist as it is
if {$opt(stages) ne ""} {
  synthesize -stages [file normalize $opt(stages)]
} else {
  synthesize
}

# ============================================================================
# Results
# ============================================================================
write_netlist $out/$opt(top).v
write_register_record -flat $out/registers.tsv

report_results                  > $out/results.rpt
report_cell_usage -flat         > $out/cells.rpt
report_cell_usage               > $out/cells_by_module.rpt
report_design_area              > $out/area.rpt
report_memories                 > $out/memories.rpt
report_worst_slack -max         > $out/timing.rpt
report_tns -max                 >> $out/timing.rpt
report_checks -path_count 20    >> $out/timing.rpt
report_checks -path_count 100000 -slack_max 0 -format end > $out/failing.rpt
report_checks -path_count 100000 -slack_max 90 -format end > $out/margin.rpt
report_estimate -path_count 4   > $out/estimate.rpt

# ============================================================================
# Timing by unit
# ============================================================================
# Worst setup endpoint of each unit, given as NAME=PATTERN on the flat
# instance names. A unit that matches nothing is listed without a slack.
proc report_units {units report paths} {
  set channel [open $report w]
  puts $channel [format "%-16s %10s  %-60s %s" unit slack endpoint startpoint]
  file delete $paths
  foreach unit $units {
    set split [string first = $unit]
    set name [string range $unit 0 [expr {$split - 1}]]
    set pattern [string range $unit [expr {$split + 1}] end]
    report_checks -to $pattern -format end -path_count 1 > $paths.part
    set part [open $paths.part r]
    set line [read $part]
    close $part
    if {[regexp {Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack start]} {
      puts $channel [format "%-16s %10.1f  %-60s %s" $name $slack $endpoint $start]
      report_checks -to $pattern -path_count 1 >> $paths
    } else {
      puts $channel [format "%-16s %10s  %s" $name - "no endpoint matches $pattern"]
    }
  }
  file delete $paths.part
  close $channel
}

if {[llength $opt(units)]} {
  report_units $opt(units) $out/units.rpt $out/units_paths.rpt
}

# ============================================================================
# Cells and area by unit
# ============================================================================
# Logic cells of the flat netlist have made-up names. A unit therefore holds
# the cells that its pattern names (registers, macros, kept copies) and the
# logic in the fan-in of their inputs, back to other registers, macros and
# ports. Logic that feeds two units counts in both, and so does a unit that
# lies inside another, so the rows do not add up to the design row.
proc report_unit_area {units report} {
  # SRAM macros count as registers there, so they are kept apart
  array set register {}
  array set boundary {}
  foreach cell [get_cells -quiet -filter "is_macro == 1" *] {
    set boundary([get_full_name $cell]) 1
  }
  foreach cell [all_registers -cells] {
    set full [get_full_name $cell]
    if {![info exists boundary($full)]} {
      set register($full) 1
    }
    set boundary($full) 1
  }

  set channel [open $report w]
  puts $channel [format "%-16s %10s %10s %14s" unit cells registers area]
  foreach unit $units {
    set split [string first = $unit]
    set name [string range $unit 0 [expr {$split - 1}]]
    set pattern [string range $unit [expr {$split + 1}] end]
    set own [get_cells -quiet $pattern]
    if {![llength $own]} {
      puts $channel [format "%-16s %10s %10s %14s  no cell matches %s" $name - - - $pattern]
      continue
    }

    array unset seen
    set cells 0
    set registers 0
    set area 0.0
    foreach cell $own {
      set full [get_full_name $cell]
      set seen($full) 1
      incr cells
      if {[info exists register($full)]} {
        incr registers
      }
      set area [expr {$area + [get_property $cell area]}]
    }
    set inputs [get_pins -quiet -of_objects $own -filter "direction == input"]
    foreach cell [get_fanin -to $inputs -only_cells] {
      set full [get_full_name $cell]
      if {[info exists seen($full)] || [info exists boundary($full)]} {
        continue
      }
      set seen($full) 1
      incr cells
      set area [expr {$area + [get_property $cell area]}]
    }
    puts $channel [format "%-16s %10d %10d %14.3f" $name $cells $registers $area]
  }

  set all [get_cells *]
  set area 0.0
  foreach cell $all {
    set area [expr {$area + [get_property $cell area]}]
  }
  puts $channel [format "%-16s %10d %10d %14.3f" design [llength $all] \
                   [array size register] $area]
  close $channel
}

if {[llength $opt(units)]} {
  set area_start [clock milliseconds]
  report_unit_area $opt(units) $out/units_area.rpt
  puts [format "units_area.rpt: %.1f s" [expr {([clock milliseconds] - $area_start) / 1000.0}]]
}

# ============================================================================
# TMR copies
# ============================================================================
# Count the register bits of every voted copy by fate, for the design and for
# each unit of units= (matched on the source name, with the kept hierarchy's
# separator read as a dot). The three copies of each register must all be
# kept, so any merged or removed bit fails the run.
proc count_tmr_copies {record report units unit_report} {
  set channel [open $record r]
  set lines [split [read $channel] "\n"]
  close $channel

  set names {}
  set patterns {}
  foreach unit $units {
    set split [string first = $unit]
    lappend names [string range $unit 0 [expr {$split - 1}]]
    lappend patterns [string range $unit [expr {$split + 1}] end]
  }
  array set kept {}
  array set lost {}
  foreach name [concat design $names] {
    foreach copy {0 1 2} {
      set kept($name,$copy) 0
      set lost($name,$copy) 0
    }
  }

  set lost_names {}
  foreach line $lines {
    if {[string match "#*" $line] || $line eq ""} {
      continue
    }
    set fields [split $line "\t"]
    set source [lindex $fields 0]
    set fate   [lindex $fields 1]
    if {![regexp {u_copy_([012])[./]q_r} $source -> copy]} {
      continue
    }
    set flat [string map {/ .} $source]
    set owners {design}
    foreach name $names pattern $patterns {
      if {[string match $pattern $flat]} {
        lappend owners $name
      }
    }
    foreach name $owners {
      if {$fate eq "kept"} {
        incr kept($name,$copy)
      } else {
        incr lost($name,$copy)
      }
    }
    if {$fate ne "kept" && [llength $lost_names] < 20} {
      lappend lost_names "$source $fate"
    }
  }

  set channel [open $report w]
  puts $channel [format "%-8s %10s %10s" copy kept "not kept"]
  foreach copy {0 1 2} {
    puts $channel [format "%-8s %10d %10d" u_copy_$copy $kept(design,$copy) $lost(design,$copy)]
  }
  foreach name $lost_names {
    puts $channel "not kept: $name"
  }
  close $channel

  # Units may overlap, so their rows need not add up to the design row
  set channel [open $unit_report w]
  puts $channel [format "%-16s %10s %10s %10s %10s" unit copy_0 copy_1 copy_2 not_kept]
  foreach name [concat $names design] {
    set missing [expr {$lost($name,0) + $lost($name,1) + $lost($name,2)}]
    puts $channel [format "%-16s %10d %10d %10d %10d" $name \
                     $kept($name,0) $kept($name,1) $kept($name,2) $missing]
  }
  close $channel

  set total [expr {$kept(design,0) + $kept(design,1) + $kept(design,2)}]
  set missing [expr {$lost(design,0) + $lost(design,1) + $lost(design,2)}]
  puts "TMR copies: $kept(design,0) + $kept(design,1) + $kept(design,2) = $total bits kept,\
        $missing not kept"
  return [expr {$total > 0 && $missing == 0 && $kept(design,0) == $kept(design,1)
                && $kept(design,1) == $kept(design,2)}]
}

set tmr_ok [count_tmr_copies $out/registers.tsv $out/tmr.rpt $opt(units) $out/tmr_units.rpt]

# ============================================================================
# Summary
# ============================================================================
set channel [open $out/summary.txt w]
puts $channel [format "%-20s %s" top $opt(top)]
puts $channel [format "%-20s %s" parameters $opt(parameters)]
puts $channel [format "%-20s %.1f" worst_setup_slack [worst_slack -max]]
puts $channel [format "%-20s %.1f" total_negative [total_negative_slack -max]]
puts $channel [format "%-20s %s" tmr_copies_kept [expr {$tmr_ok ? "yes" : "no"}]]
close $channel

if {!$tmr_ok} {
  puts stderr "synth.tcl: TMR copies were merged or removed, see $out/tmr.rpt"
  exit 1
}
