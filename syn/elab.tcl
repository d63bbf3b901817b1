# elaborate the whole design and fail on latches, loops, undriven or multiply driven nets
set small [expr {[info exists ::env(YOSYS_ELAB_SMALL)] && $::env(YOSYS_ELAB_SMALL) eq "1"}]
set params {}
if {$small} {
  set params {-G NUM_PORTS=4 -G NUM_CELLS=4096 -G NUM_CLASSES=4 -G NUM_GROUPS=256}
}
yosys read_slang --ignore-assertions --top tn_top {*}$params -f rtl/tn_top.f
yosys hierarchy -check -top tn_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
