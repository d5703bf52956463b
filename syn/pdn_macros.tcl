# Power grid of a run that places laid-out macros

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid of the platform, with M7 straps above it
# The laid-out macros stop at M6, so the M7 straps run across them and are the
# only layer that reaches their M6 power pins.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# Laid-out macros, powered from the M7 straps
set laid_out {}
foreach macro $::env(HGM_PNR_MACROS) {
  lappend laid_out $macro
}
define_pdn_grid -name {laid_out} -voltage_domains {CORE} -macro -cells $laid_out \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {laid_out} -layers {M6 M7}

# Find macros that place macros of their own
# Such a macro (a lane group of hgm_reduce) is powered through its own M7
# straps, so its power pins are on M7 and block the parent's M7 straps there.
set nested 0
foreach macro $laid_out {
  set master [[ord::get_db] findMaster $macro]
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] eq "M7"} {
          set nested 1
        }
      }
    }
  }
}

# Reach M7 power pins from M8 straps
if {$nested} {
  add_pdn_stripe -grid {top} -layer {M8} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
  add_pdn_connect -grid {top} -layers {M7 M8}
  add_pdn_connect -grid {laid_out} -layers {M7 M8}
}

# Register-file macros of the platform, with their pins on M4
define_pdn_grid -name {CORE_macro_grid_1} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {CORE_macro_grid_1} -layers {M4 M5}
define_pdn_grid -name {CORE_macro_grid_2} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {CORE_macro_grid_2} -layers {M4 M5}
