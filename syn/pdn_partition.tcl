# grid of a partition that is a block of a split unit, with its supply pins on M7
source [file join [file dirname [info script]] pdn_grid.tcl]

tn_supply
tn_cell_grid {M7}
tn_macro_grids
