# Second detailed route where the first leaves violations
# The router goes on from the wires it has, and one more call can open knots
# left at crowded macro pins.
set channel [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
set violations [regexp -all -line {^violation type:} [read $channel]]
close $channel
if {$violations > 0} {
  puts "detailed route again: $violations violations left"
  detailed_route {*}$::all_args
}
