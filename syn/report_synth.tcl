source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

puts "worst setup slack (ps)"
report_worst_slack -max -digits 0
report_tns -digits 0

puts "ten worst endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format summary -digits 0

# register inputs grouped by unit, the netlist may keep the unit hierarchy
set units {u_ing u_arb u_fl u_buf u_adm u_qm u_sch u_egr u_csr}
set unit_pins [dict create]
foreach pin [all_registers -data_pins] {
  set unit [lindex [split [get_full_name $pin] "./"] 0]
  if {$unit in $units} {
    dict lappend unit_pins $unit $pin
  }
}

puts "worst path into each unit"
dict for {unit pins} $unit_pins {
  report_checks -path_delay max -to $pins -format summary -digits 0
}

puts "worst path"
report_checks -path_delay max -fields {fanout} -digits 0

report_design_area
report_cell_usage
