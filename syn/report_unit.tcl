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

set worst [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
path_summary "worst path" $worst

# register to register, the inputs and outputs carry the 20% budget of the sdc
set internal [lindex [find_timing_paths -path_delay max -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]] 0]
path_summary "internal path" $internal

report_checks -path_delay max -fields {fanout} -digits 0

# port figures for the connection check, in ps from the clock edge
# An output bus gets the latest arrival of its paths from registers, an input
# bus the latest arrival that its paths into registers allow, and each pair of
# an input and an output bus joined by a path its worst delay. A bus with no
# such path gets "none", which the check reports.
#
# A query with -from pins runs a filtered search of its own, which took more
# than 35 minutes over the buses of tn_sch. Each input bus is launched by a
# virtual clock of its own instead, so one plain search finds every figure and
# the queries pick their paths by launching clock.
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

set outputs [all_outputs]
set register_data [all_registers -data_pins]
set buses [dict create]
foreach port [concat [all_inputs -no_clocks] $outputs] {
  dict lappend buses "[get_property $port direction] [bus_of $port]" $port
}

# one launching clock per input bus
set period [get_property [get_clocks i_clk] period]
set bus_clock [dict create]
dict for {key ports} $buses {
  lassign $key direction name
  if {$direction eq "input"} {
    set clock "port_clock_[dict size $bus_clock]"
    create_clock -name $clock -period $period
    set_input_delay -max 0 -clock $clock $ports
    set_input_delay -min 0 -clock $clock $ports
    dict set bus_clock $name $clock
  }
}

set output_arrival [dict create]
foreach path_end [worst_ends i_clk $outputs] {
  set name [bus_of [get_property $path_end endpoint]]
  set arrival [edge_arrival $path_end end]
  if {![dict exists $output_arrival $name] || $arrival > [dict get $output_arrival $name]} {
    dict set output_arrival $name $arrival
  }
}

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

  set clock [dict get $bus_clock $name]
  set path_end [lindex [find_timing_paths -path_delay max -from [get_clocks $clock] \
                          -to $register_data -group_path_count 1] 0]
  if {$path_end ne ""} {
    set figure [format %.0f [expr {[edge_arrival $path_end 0] + [get_property $path_end slack]}]]
  }
  puts $port_file "input $name required $figure"
  set through [dict create]
  foreach path_end [worst_ends $clock $outputs] {
    set sink [bus_of [get_property $path_end endpoint]]
    set delay [expr {[edge_arrival $path_end end] - [edge_arrival $path_end 0]}]
    if {![dict exists $through $sink] || $delay > [dict get $through $sink]} {
      dict set through $sink $delay
    }
  }
  dict for {sink delay} $through {
    puts $port_file "through $name $sink [format %.0f $delay]"
  }
}
close $port_file
