# RESET RELEASE
# Sourced before clock tree synthesis, once placement has buffered the reset trees. From here on the release of
# both resets is timed as any other input, with the port delays of the SDC, so recovery and removal are checked
# and repaired at both corners. The write of the SDC after clock tree synthesis carries this into routing.
foreach reset {rst_ni presetn_i} {
  set port [get_ports -quiet $reset]
  if {[llength $port] > 0} {
    unset_path_exceptions -from $port
  }
}

# The error log samples rst_ni as data through its own synchronizer, so that one path stays false.
# Placement may add tie cells named after it, so only its flop is taken.
set sync {}
foreach cell [get_cells -quiet -hierarchical *u_lsu_reset_sync*meta_q*] {
  if {[string match *DFF* [get_property $cell ref_name]]} {
    lappend sync $cell
  }
}
if {$::env(DESIGN_NAME) in {lcr_lsu lcr_errlog}} {
  if {[llength $sync] != 1} {
    error "reset timing: expected one first stage of the error log's reset synchronizer, found [llength $sync]"
  }
  set_false_path -from [get_ports rst_ni] -to $sync
}
