# Worst setup and hold slack of the routed layout at each corner, from the flow's extracted parasitics
define_corners WC BC
foreach lib [concat $::env(SLOW_LIBS) $::env(MACRO_LIBS)] { read_liberty -corner WC $lib }
foreach lib [concat $::env(FAST_LIBS) $::env(MACRO_LIBS)] { read_liberty -corner BC $lib }
read_db $::env(ROUTED_DB)
read_sdc $::env(ROUTED_SDC)
foreach corner {WC BC} { read_spef -corner $corner $::env(ROUTED_SPEF) }

# Recovery and removal of the reset release, which the setup and hold figures above also include. A unit
# with a reset port must have such checks, or its reset was left untimed.
proc async_slack {corner delay} {
  set paths [find_timing_paths -corner $corner -path_group asynchronous -path_delay $delay -group_path_count 1]
  if {[llength $paths] > 0} {
    return [format "%.1f" [get_property [lindex $paths 0] slack]]
  }
  if {[llength [get_ports -quiet {rst_ni presetn_i}]] > 0} {
    return missing
  }
  return none
}

foreach corner {WC BC} {
  puts [format "corner %s setup %.1f hold %.1f" $corner \
    [worst_slack -corner $corner -max] \
    [worst_slack -corner $corner -min]]
  puts [format "corner %s recovery %s removal %s" $corner \
    [async_slack $corner max] \
    [async_slack $corner min]]
}
exit
