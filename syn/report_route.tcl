source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

# wires from the routed layout
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)

# fill, tap and end cells are left out of the count, partitions placed as blocks are counted apart
set block_masters [expr {[info exists ::env(BLOCKS)] ? $::env(BLOCKS) : {}}]
set cells 0
set blocks 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[lsearch -exact $block_masters [$master getName]] >= 0} {
    incr blocks
  } elseif {![string match "CORE_SPACER" $type] && ![string match "*WELLTAP" $type]
      && ![string match "ENDCAP*" $type]} {
    incr cells
  }
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "no detailed route DRC report $drc_file"
}
set drc 0
set stream [open $drc_file]
while {[gets $stream line] >= 0} {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc
  }
}
close $stream

puts "layout $::env(DESIGN_NAME)"
puts "cells $cells"
puts "blocks $blocks"
report_design_area
foreach {label scene delay} {"setup WC" WC max "hold WC" WC min "setup BC" BC max "hold BC" BC min} {
  set path [lindex [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1] 0]
  if {$path eq ""} {
    error "no timed path for $label"
  }
  puts "$label (ps) [format %.1f [get_property $path slack]]"
}
puts "drc $drc"
puts "unrouted $unrouted"
