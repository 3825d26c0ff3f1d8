# Worst setup and hold slack of the routed layout at each corner, from the flow's extracted parasitics
define_corners WC BC
foreach lib [concat $::env(SLOW_LIBS) $::env(MACRO_LIBS)] { read_liberty -corner WC $lib }
foreach lib [concat $::env(FAST_LIBS) $::env(MACRO_LIBS)] { read_liberty -corner BC $lib }
read_db $::env(ROUTED_DB)
read_sdc $::env(ROUTED_SDC)
foreach corner {WC BC} { read_spef -corner $corner $::env(ROUTED_SPEF) }

foreach corner {WC BC} {
  puts [format "corner %s setup %.1f hold %.1f" $corner \
    [worst_slack -corner $corner -max] \
    [worst_slack -corner $corner -min]]
}
exit
