# Legalization reach after placement

# Give the flow's own legalization calls in clock tree synthesis and global
# routing the reach of detailed placement. Clock tree synthesis puts the
# leaf buffers of a macro row between the macros at the die edge, and seven
# of those in mns_stage_exact sat beyond the default reach of 27 um.
if {[info commands stock_detailed_placement] eq ""} {
  rename detailed_placement stock_detailed_placement
  proc detailed_placement {args} {
    if {[llength $args] == 0} {
      set args [list -max_displacement $::env(MNS_LEGALIZE_REACH)]
    }
    stock_detailed_placement {*}$args
  }
}
