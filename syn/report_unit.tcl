# a unit with black boxes stops the flow's loader, so plain OpenSTA links it and
# leaves the black boxes out of the counts
set flow [expr {[info commands ord::get_db_block] ne ""}]
if {$flow} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 1_synth.odb 1_synth.sdc
} else {
  foreach lib $::env(LIB_FILES) {
    read_liberty $lib
  }
  # OpenSTA reads no parameter overrides, which Yosys writes on black boxes
  set stream [open $::env(RESULTS_DIR)/1_2_yosys.v]
  set netlist [regsub -all {#\(\n.*?\n  \)} [read $stream] ""]
  close $stream
  set stream [open $::env(RESULTS_DIR)/1_2_yosys_sta.v w]
  puts -nonewline $stream $netlist
  close $stream
  read_verilog $::env(RESULTS_DIR)/1_2_yosys_sta.v
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
}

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
set area 0
set macro_types [dict create]
if {$flow} {
  set masters {}
  foreach inst [[ord::get_db_block] getInsts] {
    lappend masters [[$inst getMaster] getName]
  }
} else {
  set masters {}
  set black_boxes 0
  foreach inst [get_cells -hierarchical * -filter "is_hierarchical==0"] {
    set cell [get_property $inst liberty_cell]
    if {$cell eq "" || $cell eq "NULL"} {
      incr black_boxes
      continue
    }
    lappend masters [get_name $cell]
    set area [expr {$area + [get_property $cell area]}]
  }
}
foreach master $masters {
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
if {$flow} {
  report_design_area
} else {
  puts "black boxes $black_boxes"
  puts "Design area [format %.0f $area] um^2"
}

set worst [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
path_summary "worst path" $worst

# register to register, the inputs and outputs carry the 20% budget of the sdc
set internal [lindex [find_timing_paths -path_delay max -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]] 0]
path_summary "internal path" $internal

report_checks -path_delay max -fields {fanout} -digits 0

# worst slack of every port bus, for the budgets between units
# An input bit with no timed path (an unused bit) reads as minus its input delay
# rather than infinite. Bits at that value are timed again with one path search
# per bus, and left out when no path starts at them. The input delay is 20% of
# the period, as in constraint.sdc.
set io_delay [expr {0.2 * [get_property [lindex [all_clocks] 0] period]}]
set port_file [open $::env(REPORTS_DIR)/unit_ports.txt w]
set buses [dict create]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
  dict lappend buses "$name [get_property $port direction]" $port
}
dict for {key ports} $buses {
  set worst ""
  set negative {}
  foreach port $ports {
    set slack [get_property $port slack_max]
    if {$slack eq "INF" || $slack eq ""} {
      continue
    }
    if {abs($slack + $io_delay) < 1 && [lindex $key 1] eq "input"} {
      lappend negative $port
    } elseif {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$negative ne ""} {
    set path_end [lindex [find_timing_paths -path_delay max -group_path_count 1 -from $negative] 0]
    if {$path_end ne ""} {
      set slack [get_property $path_end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$worst ne ""} {
    puts $port_file "$key [format %.0f $worst]"
  }
}
close $port_file
