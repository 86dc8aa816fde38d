# Power grid of the ASAP7 core and its RAM macros

# Supply nets
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard-cell rails and the M5 and M6 mesh
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Macro straps
#
# The narrowest macros (fakeram_512x8, 4.2 um) can sit between two M5 pairs
# of the 5.4 um mesh and lose a supply, so each macro gets its own M5 pairs
# at 2.16 um, tied to its M4 pins and to the M6 mesh above. The halo is kept
# to 0.5 um because a wider one cuts the mesh away from short rows beside
# the macros.
define_pdn_grid -name {macro} -voltage_domains {CORE} -macro -default \
  -halo {0.5 0.5 0.5 0.5}
add_pdn_stripe -grid {macro} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} -offset {0.300}
add_pdn_connect -grid {macro} -layers {M4 M5}
add_pdn_connect -grid {macro} -layers {M5 M6}
