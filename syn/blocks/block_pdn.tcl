add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# CORE GRID
# The platform's block grid, with the supply pins on M5 for the parent's
# M6 stripes to reach.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M5}
add_pdn_ring -grid {top} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} \
  -core_offset {0.084}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} \
  -offset {1.5} -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M4 M5}

# RAM MACROS
# The platform's block grid leaves macros out. The register files of the
# back end have their supply pins on M4, under the M5 stripes.
define_pdn_grid -name {rams} -voltage_domains {CORE} -macro -default \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {rams} -layers {M4 M5}
