# SUPPLY NETS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# CORE GRID
# The same rails and straps as the platform's own grid for a flat block.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# REGISTER FILE MACROS
set register_files {}
foreach inst [[ord::get_db_block] getInsts] {
  set name [[$inst getMaster] getName]
  if {[string match fakeregfile_* $name] && [lsearch -exact $register_files $name] < 0} {
    lappend register_files $name
  }
}
if {[llength $register_files] > 0} {
  define_pdn_grid -name {register_files} -voltage_domains {CORE} -macro -cells $register_files \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {register_files} -layers {M4 M5}
}

# HARD BLOCKS
# The blocks get no grid of their own. Their supply straps lie on M6 under
# the blocked M7 of their abstract, where no via from the top can land, so
# the top's grid only stops at their edges.
