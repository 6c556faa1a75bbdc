source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out_dir $::env(TMO_REPORT_DIR)
file mkdir $out_dir
set block [ord::get_db_block]

# PARASITICS
# The routed wires are extracted for both corners, as the final report does.
if {[env_var_exists_and_non_empty RCX_RULES]} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $out_dir/routed.spef
  read_spef $out_dir/routed.spef
  set parasitics "extracted"
} else {
  estimate_parasitics -global_routing
  set parasitics "global routes"
}

# CELLS AND AREA
# Fill, tap and decap cells have no logic and are counted apart.
set physical_patterns [concat $::env(FILL_CELLS) [list $::env(TAP_CELL_NAME)]]
set logic_cells 0
set logic_area 0
set physical_cells 0
set macros 0
set physical_names {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[lsearch -exact $physical_patterns $name] >= 0} {
    incr physical_cells
    if {[lsearch -exact $physical_names $name] < 0} {
      lappend physical_names $name
    }
  } else {
    incr logic_cells
    set logic_area [expr {$logic_area + double([$master getWidth]) * [$master getHeight]}]
    if {[$master isBlock]} {
      incr macros
    }
  }
}

# ROUTING
# A signal net with more than one pin must carry a routed wire.
set unrouted 0
set unrouted_names {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {[llength $unrouted_names] < 10} {
      lappend unrouted_names [$net getName]
    }
  }
}

# DESIGN RULES
# The router's report of the violations left after its last pass. A missing
# report leaves the count out, so the table fails.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count "missing"
if {[file exists $drc_file]} {
  set drc_count 0
  set text_lines 0
  set fh [open $drc_file r]
  foreach line [split [read $fh] "\n"] {
    if {[string trim $line] ne ""} {
      incr text_lines
    }
    if {[regexp {^\s*violation type:} $line]} {
      incr drc_count
    }
  }
  close $fh
  # A report with text but no violation found in it is not a clean one.
  if {$text_lines > 0 && $drc_count == 0} {
    set drc_count "unreadable"
  }
  file copy -force $drc_file $out_dir/route_drc.rpt
}

# TIMING
set fh [open $out_dir/layout.rpt w]
puts $fh "unit: $::env(DESIGN_NICKNAME)"
puts $fh "top: $::env(DESIGN_NAME)"
puts $fh "parasitics: $parasitics"
puts $fh "cells: $logic_cells"
puts $fh "macros: $macros"
puts $fh "physical_cells: $physical_cells"
set dbu [$block getDbUnitsPerMicron]
set area_um2 [expr {$logic_area / $dbu / $dbu}]
set core_um2 [expr {double([[$block getCoreArea] area]) / $dbu / $dbu}]
puts $fh "area_um2: [format %.1f $area_um2]"
puts $fh "core_um2: [format %.1f $core_um2]"
puts $fh "utilization_pct: [format %.1f [expr {100.0 * $area_um2 / $core_um2}]]"
puts $fh "unrouted_nets: $unrouted"
puts $fh "drc_violations: $drc_count"
foreach corner $::env(CORNERS) {
  puts $fh "setup_slack_ps_$corner: [format %.1f [worst_slack -max -corner $corner]]"
  puts $fh "hold_slack_ps_$corner: [format %.1f [worst_slack -min -corner $corner]]"
}
close $fh

foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 5 -format full_clock_expanded \
    > $out_dir/setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 -format full_clock_expanded \
    > $out_dir/hold_$corner.rpt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/design_rules.rpt
if {$unrouted > 0} {
  puts "unrouted nets: $unrouted_names"
}

# NETLIST FOR EQUIVALENCE
write_verilog -remove_cells $physical_names $out_dir/routed.v
