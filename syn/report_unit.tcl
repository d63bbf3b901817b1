# setup is checked at the WC corner only, and the BC corner more than doubled
# the time of each timing update
set ::env(CORNERS) WC
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# depth counts the cells a path passes through between its start and end points
proc path_summary {label path_end} {
  if {$path_end eq ""} {
    puts "$label none"
    return
  }
  set start_pin [get_property $path_end startpoint]
  set start_inst ""
  if {![get_property $start_pin is_port]} {
    set start_inst [get_full_name [$start_pin instance]]
  }
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    if {[get_full_name [$pin instance]] ne $start_inst} {
      incr depth
    }
  }
  puts "$label slack (ps) [format %.0f [get_property $path_end slack]]"
  puts "$label start [get_full_name $start_pin]"
  puts "$label end [get_full_name [get_property $path_end endpoint]]"
  puts "$label depth $depth"

  # an unbuffered net of high fanout shows as one slow stage
  set points [get_property $path_end points]
  set previous [get_property [lindex $points 0] arrival]
  set stage 0
  set stage_pin [get_property [lindex $points 0] pin]
  foreach point [lrange $points 1 end] {
    set arrival [get_property $point arrival]
    if {$arrival - $previous > $stage} {
      set stage [expr {$arrival - $previous}]
      set stage_pin [get_property $point pin]
    }
    set previous $arrival
  }
  set loads [get_pins -quiet -of_objects [get_nets -of_objects $stage_pin] -filter "direction==input"]
  puts "$label slowest stage (ps) [format %.0f $stage] fanout [llength $loads]"
}

set cells 0
set flops 0
set macros 0
set macro_types [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  incr cells
  if {[string match "DFF*" $master]} {
    incr flops
  }
  if {[string match "fake*" $master]} {
    incr macros
    dict incr macro_types $master
  }
}

puts "unit $::env(DESIGN_NAME)"
puts "cells $cells"
puts "flops $flops"
puts "macros $macros"
dict for {master count} $macro_types {
  puts "macro $master $count"
}
report_design_area

# input delays
# OpenSTA gives the arrival at each input port with a delay a tag of its own,
# and finding a new tag takes time in proportion to the tags already made, so
# a timing update grows with the square of the input count (six minutes for
# the 14,129 inputs of tn_sch). The delays of the sdc are removed, and the
# inputs are timed in groups of at most input_group_size ports.
set input_group_size 2000
set start_time [clock seconds]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set register_data [all_registers -data_pins]

set input_delay [dict create]
set sdc_file [open $::env(RESULTS_DIR)/1_synth.sdc]
foreach line [split [read $sdc_file] "\n"] {
  if {[regexp {^set_input_delay (\S+) -clock \[get_clocks \{i_clk\}\] (?:-rise )?(?:-fall )?-max .*\[get_ports \{(.+)\}\]$} \
         $line -> delay port]} {
    if {![dict exists $input_delay $port] || $delay > [dict get $input_delay $port]} {
      dict set input_delay $port $delay
    }
  }
}
close $sdc_file
foreach port $inputs {
  if {![dict exists $input_delay [get_full_name $port]]} {
    error "no maximum input delay for [get_full_name $port] in 1_synth.sdc"
  }
}
unset_input_delay -clock i_clk $inputs

proc edge_arrival {path_end index} {
  return [get_property [lindex [get_property $path_end points] $index] arrival]
}

proc bus_of {pin} {
  return [regsub {\[[0-9]+\]$} [get_full_name $pin] ""]
}

proc worst_ends {clock pins} {
  return [find_timing_paths -path_delay max -from [get_clocks $clock] -to $pins \
            -group_path_count [llength $pins] -endpoint_path_count 1]
}

proc worst_end {clock args} {
  return [lindex [find_timing_paths -path_delay max -from [get_clocks $clock] {*}$args \
                    -group_path_count 1] 0]
}

# port figures for the connection check, in ps from the clock edge
# An output bus gets the latest arrival of its paths from registers, an input
# bus the latest arrival that its paths into registers allow, and each pair of
# an input and an output bus joined by a path its worst delay. A bus with no
# such path gets "none", which the check reports.
set buses [dict create]
foreach port [concat $inputs $outputs] {
  dict lappend buses "[get_property $port direction] [bus_of $port]" $port
}

set output_arrival [dict create]
foreach path_end [worst_ends i_clk $outputs] {
  set name [bus_of [get_property $path_end endpoint]]
  set arrival [edge_arrival $path_end end]
  if {![dict exists $output_arrival $name] || $arrival > [dict get $output_arrival $name]} {
    dict set output_arrival $name $arrival
  }
}
set worst_slack [get_property [lindex [find_timing_paths -path_delay max -group_path_count 1] 0] slack]

# one virtual clock per input bus, with the period of i_clk
set period [get_property [get_clocks i_clk] period]
set bus_clock [dict create]
set groups [list]
set group [list]
set group_ports 0
dict for {key ports} $buses {
  lassign $key direction name
  if {$direction ne "input"} {
    continue
  }
  set clock "port_clock_[dict size $bus_clock]"
  create_clock -name $clock -period $period
  dict set bus_clock $name $clock
  while {[llength $ports] > 0} {
    if {$group_ports == $input_group_size} {
      lappend groups $group
      set group [list]
      set group_ports 0
    }
    set count [expr {min([llength $ports], $input_group_size - $group_ports)}]
    lappend group $name [lrange $ports 0 [expr {$count - 1}]]
    set ports [lrange $ports $count end]
    incr group_ports $count
  }
}
if {$group_ports > 0} {
  lappend groups $group
}

# input groups
# Each bus of a group is launched at 0 ps by its own clock, so a search from
# that clock picks its paths without a filtered search. The worst path from an
# input under the sdc is the worst from its clock, less its input delay.
set input_required [dict create]
set through [dict create]
set input_worst_slack ""
set input_worst_port ""
foreach group $groups {
  sta::arrivals_invalid
  foreach {name ports} $group {
    set_input_delay -max 0 -clock [dict get $bus_clock $name] $ports
  }

  foreach {name ports} $group {
    set clock [dict get $bus_clock $name]
    set path_end [worst_end $clock -to $register_data]
    if {$path_end ne ""} {
      set required [expr {[edge_arrival $path_end 0] + [get_property $path_end slack]}]
      if {![dict exists $input_required $name] || $required < [dict get $input_required $name]} {
        dict set input_required $name $required
      }
    }

    foreach path_end [worst_ends $clock $outputs] {
      set sink [bus_of [get_property $path_end endpoint]]
      set delay [expr {[edge_arrival $path_end end] - [edge_arrival $path_end 0]}]
      if {![dict exists $through $name $sink] || $delay > [dict get $through $name $sink]} {
        dict set through $name $sink $delay
      }
    }

    set path_end [worst_end $clock]
    if {$path_end ne ""} {
      set port [get_full_name [get_property $path_end startpoint]]
      set slack [expr {[get_property $path_end slack] - [dict get $input_delay $port]}]
      if {$input_worst_slack eq "" || $slack < $input_worst_slack} {
        set input_worst_slack $slack
        set input_worst_port $port
      }
    }
  }

  foreach {name ports} $group {
    unset_input_delay -clock [dict get $bus_clock $name] $ports
  }
}
puts "port figures from [llength $groups] input groups in [expr {[clock seconds] - $start_time}] s"

set port_file [open $::env(REPORTS_DIR)/unit_ports.txt w]
dict for {key ports} $buses {
  lassign $key direction name
  set figure none
  if {$direction eq "output"} {
    if {[dict exists $output_arrival $name]} {
      set figure [format %.0f [dict get $output_arrival $name]]
    }
    puts $port_file "output $name arrival $figure"
    continue
  }
  if {[dict exists $input_required $name]} {
    set figure [format %.0f [dict get $input_required $name]]
  }
  puts $port_file "input $name required $figure"
  if {[dict exists $through $name]} {
    dict for {sink delay} [dict get $through $name] {
      puts $port_file "through $name $sink [format %.0f $delay]"
    }
  }
}
close $port_file

# worst path under the sdc
# Only the input that starts the worst path gets its delay back, which gives
# the same worst path as all of them.
sta::arrivals_invalid
if {$input_worst_slack ne "" && $input_worst_slack < $worst_slack} {
  set_input_delay -max [dict get $input_delay $input_worst_port] -clock i_clk \
    [get_ports $input_worst_port]
}
set worst [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
path_summary "worst path" $worst

# register to register, the inputs and outputs carry the 20% budget of the sdc
set internal [lindex [find_timing_paths -path_delay max -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]] 0]
path_summary "internal path" $internal

report_checks -path_delay max -fields {fanout} -digits 0
