# The platform's grid of M1 and M2 rails and M5 and M6 stripes, with two
# changes for boxes. A block that another block holds as a box stops at M5 and
# brings its power out on the M5 stripes, so that the parent's M6 stripes can
# pass over it and drop onto them. A block with a box inside cannot be a box
# itself, because its boxes need M6.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

set boxes [expr {[info exists ::env(BOX_MODELS)] ? $::env(BOX_MODELS) : {}}]
set boxed [expr {[info exists ::env(MODEL_CELL)] && $::env(MODEL_CELL) ne ""}]
if {$boxed && [llength $boxes] > 0} {
  error "pdn.tcl: $::env(MODEL_CELL) holds boxes and is a box itself"
}

# standard cell grid
define_pdn_grid -name {top} -voltage_domains {CORE} -pins [expr {$boxed ? {M5} : {M6}}]
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
if {!$boxed} {
  add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
  add_pdn_connect -grid {top} -layers {M5 M6}
}

# register file macros, with their power pins on M4
set macros {}
set placed {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  if {[[$inst getMaster] isBlock]} {
    dict set placed $master 1
  }
}
foreach master [dict keys $placed] {
  if {[lsearch $boxes $master] < 0} {
    lappend macros $master
  }
}
if {[llength $macros] > 0} {
  define_pdn_grid -name {ram} -voltage_domains {CORE} -macro -cells $macros -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {ram} -layers {M4 M5}
}

# boxes, with their power pins on M5
set present {}
foreach box $boxes {
  if {[dict exists $placed $box]} {
    lappend present $box
  }
}
if {[llength $present] > 0} {
  define_pdn_grid -name {box} -voltage_domains {CORE} -macro -cells $present -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {box} -layers {M5 M6}
}
