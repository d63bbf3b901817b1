# buffering of the synthesized netlist, to tell a fanout stage from a deep path
# before layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set_dont_use $::env(DONT_USE_CELLS)

# a new path search frees the path ends of the one before
proc slack_summary {label} {
  set path_end [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
  puts "$label worst slack (ps) [format %.0f [get_property $path_end slack]]"
  puts "$label worst end [get_full_name [get_property $path_end endpoint]]"
  set internal [lindex [find_timing_paths -path_delay max -group_path_count 1 \
    -from [all_registers -clock_pins] -to [all_registers -data_pins]] 0]
  puts "$label internal slack (ps) [format %.0f [get_property $internal slack]]"
  puts "$label internal end [get_full_name [get_property $internal endpoint]]"
  puts "$label cells [sta::network_leaf_instance_count]"
}

slack_summary synthesis

# repair_design inserts no buffer on an unplaced netlist, so every cell is put
# at one point of an empty floorplan, which leaves the nets without wire
initialize_floorplan -die_area {0 0 400 400} -core_area {10 10 390 390} \
  -site $::env(PLACE_SITE)
set point [[ord::get_db_block] micronsToDbu 100]
foreach inst [[ord::get_db_block] getInsts] {
  $inst setLocation $point $point
  $inst setPlacementStatus PLACED
}
estimate_parasitics -placement

slack_summary placed
repair_design -verbose
estimate_parasitics -placement
slack_summary repaired

report_checks -path_delay max -fields {fanout cap slew} -digits 0
