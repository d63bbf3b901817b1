# tn_top at the small size, assembled from the mapped netlists of its units
set out $::env(TN_GATE_NETLIST)
set units {tn_ing tn_arb tn_fl tn_buf tn_adm tn_mcr tn_qm tn_sch tn_wd tn_egr tn_csr}
set netlists $::env(TN_GATE_UNIT_NETLISTS)

# glue logic of tn_top
set blackboxes {}
foreach unit $units {
  lappend blackboxes --blackboxed-module $unit
}
yosys read_slang --ignore-assertions --top tn_top \
  -G NUM_PORTS=4 -G NUM_CELLS=4096 -G NUM_CLASSES=4 -G NUM_GROUPS=256 \
  {*}$blackboxes -f rtl/tn_top.f
yosys proc
yosys opt -purge
yosys techmap
yosys opt -fast -purge

# The black boxes carry every parameter of the units, which the mapped netlists no longer
# have, so the glue is written, stripped of the overrides and read back.
set glue [file rootname $out]_glue.v
yosys write_verilog -noattr $glue
set file [open $glue]
set text [read $file]
close $file
regsub -all {(tn_[a-z]+) #\(\n[^;]*?\n  \)\s+(u_[a-z]+) \(} $text {\1 \2 (} text
set file [open $glue w]
puts -nonewline $file $text
close $file
yosys design -reset
yosys read_verilog $glue

# cells and macros as black boxes, for the check of every instance
set libs $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [concat [glob $libs/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_TT_nldm_*.lib*] \
               $libs/fakeram7_256x256.lib $libs/fakeregfile_128x64.lib] {
  yosys read_liberty -lib $lib
}

# a module defined twice stops the read
foreach netlist $netlists {
  yosys read_verilog $netlist
}

# a unit port of another width than its connection means the two builds differ
set log [yosys tee -s result.string hierarchy -check -top tn_top]
if {[string match "*Resizing*" $log]} {
  error "a unit port and its connection in tn_top differ in width"
}
yosys tee -o [file rootname $out].stat stat -top tn_top
yosys write_verilog -noattr $out
