# grid of a split unit, with M8 stripes across the core that reach the M7 pins of its
# blocks and its own M7 stripes
source [file join [file dirname [info script]] pdn_grid.tcl]

set blocks $::env(BLOCKS)

tn_supply
tn_cell_grid {M8}
add_pdn_stripe -grid {top} -layer {M8} -width {0.48} -spacing {0.16} -pitch {10.8} -offset {2.0} \
  -snap_to_grid
add_pdn_connect -grid {top} -layers {M7 M8}

define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $blocks -halo {0 0 0 0}
add_pdn_connect -grid {blocks} -layers {M7 M8}

tn_macro_grids {*}$blocks
