add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# standard cell grid, as in the platform's M1-M2-M5-M6 strategy
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# RAM macros have their power pins on M4, the hardened blocks have M5 stripes and leave M6 free
set rams {}
set blocks {}
foreach macro [find_macros] {
  set master [[$macro getMaster] getName]
  if {[string match fake* $master]} {
    dict set rams $master 1
  } else {
    dict set blocks $master 1
  }
}

if {[dict size $rams] > 0} {
  define_pdn_grid -name {ram_grid} -voltage_domains {CORE} -macro -cells [dict keys $rams] \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}

if {[dict size $blocks] > 0} {
  define_pdn_grid -name {block_grid} -voltage_domains {CORE} -macro -cells [dict keys $blocks] \
    -halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
  add_pdn_connect -grid {block_grid} -layers {M5 M6}
}
