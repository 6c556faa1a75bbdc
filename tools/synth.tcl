proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# FILE LIST
# Reads a -F style list: paths count from the list's own folder.
proc read_file_list {path} {
  set base [file dirname [file normalize $path]]
  set fh [open $path r]
  set text [read $fh]
  close $fh
  set files {}
  set incdirs {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend incdirs [file normalize [file join $base $dir]]
      }
    } elseif {[regexp {^-F\s+(\S+)$} $line -> sub]} {
      lassign [read_file_list [file join $base $sub]] sub_files sub_dirs
      set files [concat $files $sub_files]
      set incdirs [concat $incdirs $sub_dirs]
    } else {
      lappend files [file normalize [file join $base $line]]
    }
  }
  return [list $files $incdirs]
}

set top      [env_or TMO_TOP tmo_dpd]
set out_dir  [file normalize [env_or TMO_OUT build/synth]]
set threads  [env_or TMO_THREADS 2]
set effort   [env_or TMO_EFFORT medium]
set keep     [env_or TMO_KEEP ""]
file mkdir $out_dir

# LIBRARIES
foreach lib [env_or TMO_LIBS ""] {
  read_liberty $lib
}
set dont_use [env_or TMO_DONT_USE ""]
if {$dont_use ne ""} {
  set_dont_use $dont_use
}
set_tie_cells -high [env_or TMO_TIEHI ""] -low [env_or TMO_TIELO ""]
set_thread_count $threads

# DESIGN
lassign [read_file_list $::env(TMO_FILELIST)] sources incdirs
set read_args [list -top $top -language 1364-2005]
foreach dir $incdirs {
  lappend read_args -include $dir
}
foreach param [env_or TMO_PARAMS ""] {
  lappend read_args -parameter $param
}
foreach define [env_or TMO_DEFINES ""] {
  lappend read_args -define $define
}
# Sub-units left as black boxes, named by their parameters as the reference
# of tmo_ref names them
set boxes [env_or TMO_BLACKBOX ""]
foreach box $boxes {
  lappend read_args -blackbox $box
}
if {$boxes ne ""} {
  lappend read_args -boxes_by_parameters
}
read_rtl {*}$read_args {*}$sources
if {$keep ne ""} {
  set_keep_hierarchy $keep
}
set_design_rules -same_polarity
set_reset_inputs [env_or TMO_RESET rst_n]
read_sdc [env_or TMO_SDC ""]

# BUILD
# The stage files guide a later equivalence proof of this netlist.
set synth_args [list -effort $effort]
set stages [env_or TMO_STAGES ""]
if {$stages ne ""} {
  lappend synth_args -stages [file normalize $stages]
}
set_layout_estimate -figures [list aim [env_or TMO_AIM 1]]
synthesize {*}$synth_args

# RESULTS
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_checks -path_count 20 -format full > $out_dir/timing.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# SUMMARY
# The cell report lists each module once, with its own cells and the count
# of each submodule, so unit figures are summed down the tree.
proc read_modules {path} {
  set fh [open $path r]
  set name ""
  set in_subs 0
  set modules [dict create]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {^=== (.+) ===} $line -> name]} {
      dict set modules $name [dict create cells 0 area 0.0 regs 0 subs {}]
      set in_subs 0
    } elseif {$name eq ""} {
      continue
    } elseif {[regexp {^\s*(\d+)\s+([0-9.]+)\s+cells\s*$} $line -> count area]} {
      dict set modules $name cells $count
      dict set modules $name area $area
    } elseif {[regexp {^\s*(\d+)\s+[0-9.]+\s+(DFF|DHL|DLL)\S*\s*$} $line -> count]} {
      dict set modules $name regs [expr {[dict get $modules $name regs] + $count}]
    } elseif {[regexp {^\s*\d+\s+-\s+submodules\s*$} $line]} {
      set in_subs 1
    } elseif {$in_subs && [regexp {^\s*(\d+)\s+-\s+(\S+)\s*$} $line -> count sub]} {
      set subs [dict get $modules $name subs]
      lappend subs [list $sub $count]
      dict set modules $name subs $subs
    }
  }
  close $fh
  return $modules
}

proc module_total {modules name} {
  set own [dict get $modules $name]
  set cells [dict get $own cells]
  set area [dict get $own area]
  set regs [dict get $own regs]
  foreach sub [dict get $own subs] {
    lassign $sub child count
    if {![dict exists $modules $child]} {
      continue
    }
    lassign [module_total $modules $child] child_cells child_area child_regs
    set cells [expr {$cells + $count * $child_cells}]
    set area [expr {$area + $count * $child_area}]
    set regs [expr {$regs + $count * $child_regs}]
  }
  return [list $cells $area $regs]
}

set summary [open $out_dir/summary.txt w]
puts $summary "top                 $top"
puts $summary "parameters          [env_or TMO_PARAMS default]"
puts $summary "clock period        [env_or TMO_PERIOD unknown] ps, slow corner"
puts $summary "unrepaired slack    [format %.1f [worst_slack -max]] ps\
  (ideal clock, wires by fan-out, no buffering)"
set fh [open $out_dir/results.rpt r]
foreach line [split [read $fh] "\n"] {
  if {[regexp {^(cells|registers|area) (\S+)$} $line -> key value]} {
    if {$key eq "area"} {
      set value "$value um2"
    }
    puts $summary [format "%-19s %s" $key $value]
  }
}
close $fh

set modules [read_modules $out_dir/cells.rpt]
if {$keep ne "" && [dict exists $modules $top]} {
  puts $summary ""
  puts $summary [format "%-16s %10s %10s %12s" module cells registers "area (um2)"]
  foreach sub [dict get $modules $top subs] {
    lassign $sub child count
    lassign [module_total $modules $child] cells area regs
    puts $summary [format "%-16s %10d %10d %12.1f" $child $cells $regs $area]
  }
  set own [dict get $modules $top]
  puts $summary [format "%-16s %10d %10d %12.1f" "(top glue)" \
    [dict get $own cells] [dict get $own regs] [dict get $own area]]
}
close $summary
