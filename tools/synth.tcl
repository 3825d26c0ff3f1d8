# Settings come from the environment: SYNTH_TOP, SYNTH_FILELIST, SYNTH_DEFINES, SYNTH_LIBS (standard cells
# first, because the first library sets the units), SYNTH_MACROS, SYNTH_SDC, SYNTH_RESET, SYNTH_DONT_USE,
# SYNTH_SAME_POLARITY (1 for a netlist that goes to the equivalence check),
# SYNTH_THREADS and SYNTH_OUT (the folder for the netlist and reports).
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} { return $::env($name) }
  if {$default ne ""} { return $default }
  error "synthesis: $name is not set"
}

# FILE LIST
proc read_filelist {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set files {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line "" line
    foreach word $line {
      if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
        foreach dir [split [string trimright $dirs +] +] { read_rtl -include $dir }
      } elseif {[regexp {^\+define\+(.*)$} $word -> names]} {
        foreach name [split [string trimright $names +] +] { read_rtl -define $name }
      } elseif {[string match {[-+]*} $word]} {
        error "synthesis: $path: option $word is not understood"
      } else {
        lappend files $word
      }
    }
  }
  return $files
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out
set_thread_count [setting SYNTH_THREADS 1]

# LIBRARIES
read_liberty -dont_use [setting SYNTH_DONT_USE] [setting SYNTH_LIBS]

# DESIGN
set_reset_inputs [setting SYNTH_RESET]
# The equivalence check pairs registers, so a register that held its complement would fail it.
if {[setting SYNTH_SAME_POLARITY 0]} { set_design_rules -same_polarity }
read_rtl -include rtl
foreach name [setting SYNTH_DEFINES] { read_rtl -define $name }
if {[info exists ::env(SYNTH_MACROS)]} {
  foreach macro $::env(SYNTH_MACROS) { read_rtl -blackbox $macro }
}
read_rtl -top $top [read_filelist [setting SYNTH_FILELIST]]
link_design $top
read_sdc [setting SYNTH_SDC]

# TARGET
# Left to itself, gatesyn trades every picosecond that its layout estimate leaves over for area, so the
# ideal-clock slack of report_checks lands up to 200 ps on either side of zero and moves with any change of the
# text. It aims at 80% of the period instead, which keeps the paths short before the layout's repair at a cost of
# under 1% in area. The clock and every constraint stay as the SDC gives them.
set_layout_estimate -figures {aim 0.8}

synthesize -stages $out/stages
write_netlist $out/$top.v

# REPORTS
report_results
report_cell_usage
report_checks -path_count 20
# A report prints, so it is sent into its file by its own last words.
report_checks -path_count 20000 -format end -slack_max 0 > $out/endpoints.txt
report_estimate -path_count 4 > $out/estimate.txt
set channel [open $out/summary.txt w]
set area 0.0
foreach cell [get_cells *] { set area [expr {$area + [get_property $cell area]}] }
puts $channel [format "worst setup slack: %.1f ps" [worst_slack -max]]
puts $channel [format "cell area: %.1f um2" $area]
close $channel
