# supply nets, the standard cell grid up to a pin layer, and the macro grids

proc tn_supply {} {
  add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
  add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
  global_connect
  set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}
}

# The M5 and M6 stripes are the platform's. The M7 stripes carry a block's supply up to
# where its parent can reach it, because a block's abstract obstructs M1 to M7 over its area.
proc tn_cell_grid {pin_layer} {
  define_pdn_grid -name {top} -voltage_domains {CORE} -pins $pin_layer
  add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
  add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
  add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.016} \
    -snap_to_grid
  add_pdn_connect -grid {top} -layers {M1 M2}
  add_pdn_connect -grid {top} -layers {M2 M5}
  add_pdn_connect -grid {top} -layers {M5 M6}
  add_pdn_connect -grid {top} -layers {M6 M7}
}

# RAM and regfile macros, as the platform connects them
proc tn_macro_grids {args} {
  set macros [list]
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock] && [lsearch -exact $args [$master getName]] < 0} {
      lappend macros [$master getName]
    }
  }
  set macros [lsort -unique $macros]
  if {[llength $macros] == 0} {
    return
  }
  define_pdn_grid -name {macro_r0} -voltage_domains {CORE} -macro -cells $macros \
    -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {macro_r0} -layers {M4 M5}
  define_pdn_grid -name {macro_r90} -voltage_domains {CORE} -macro -cells $macros \
    -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {macro_r90} -layers {M4 M5}
}
