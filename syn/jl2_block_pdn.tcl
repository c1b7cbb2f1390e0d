# ============================================================================
# jl2_block_pdn.tcl : power grid of a layout block
# ============================================================================

# Nets
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard-cell grid
# The grid ends at M5 and its M5 stripes are the block's power pins, so the
# top's M6 stripes can cross the block and connect to them.
define_pdn_grid -name {core} -voltage_domains {CORE} -pins {M5}

add_pdn_ring -grid {core} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} -core_offset {0.084}

add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} -offset {1.5} \
  -extend_to_core_ring

add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M4 M5}

# Register-file tiles, M4 pins under the M5 stripes
define_pdn_grid -name {tile_r0} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {tile_r0} -layers {M4 M5}

define_pdn_grid -name {tile_r90} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {tile_r90} -layers {M4 M5}
