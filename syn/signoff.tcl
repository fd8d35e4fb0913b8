# Routing and timing figures of a finished layout, at every corner

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set corners $::env(CORNERS)
set failures {}
set lines {}

proc figure {name value} {
  upvar lines lines
  lappend lines [format "%-24s %s" $name $value]
}

# Router violations
if {[file exists $reports/5_route_drc.rpt]} {
  set channel [open $reports/5_route_drc.rpt r]
  set drc_count [regexp -all -line {^violation type:} [read $channel]]
  close $channel
  if {$drc_count != 0} {
    lappend failures "router violations $drc_count"
  }
} else {
  set drc_count none
  lappend failures "no router violation report"
}
figure "router violations" $drc_count

# Layout and constraints
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
foreach corner $corners {
  read_spef -corner $corner $results/6_final.spef
}

# Die and utilization
# Fill and decap cells (class CORE SPACER) are left out of the cell area.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
figure "die size" [format "%.1f x %.1f um" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
figure "utilization" [format "%.1f %% of %.0f um2" [expr {100.0 * $cell_area / $core_area}] $core_area]

# Unrouted nets: a signal net with two pins or more and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
figure "signal nets" $signal_nets
figure "unrouted nets" $unrouted
if {$signal_nets == 0} {
  lappend failures "no signal net found"
} elseif {$unrouted != 0} {
  lappend failures "unrouted nets $unrouted"
}

# Port delays: every port but the clock needs a minimum and a maximum
set delays {}
set channel [open $results/6_final.sdc r]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^set_(input|output)_delay\s} $line]} {
    continue
  }
  if {![regexp {^set_(input|output)_delay\s.*\[get_ports \{([^\}]*)\}\]\s*$} $line -> kind ports]} {
    lappend failures "unread constraint: $line"
    continue
  }
  set sides {min max}
  if {[regexp {\s-min\s} $line]} {
    set sides min
  } elseif {[regexp {\s-max\s} $line]} {
    set sides max
  }
  foreach port $ports {
    foreach side $sides {
      dict set delays $kind,$side,$port 1
    }
  }
}
close $channel

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set missing {}
foreach {kind ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_ports} {
      continue
    }
    foreach side {min max} {
      if {![dict exists $delays $kind,$side,$name]} {
        lappend missing "$side $kind delay of $name"
      }
    }
  }
}
figure "ports without a delay" [llength $missing]
if {[llength $missing] > 0} {
  lappend failures "[lindex $missing 0] and [expr {[llength $missing] - 1}] more missing"
}

# Timing at each corner
foreach corner $corners {
  foreach {check side} {setup max hold min} {
    set slack [worst_slack -corner $corner -$side]
    if {![string is double -strict $slack] || $slack > 1e29} {
      lappend failures "$check at $corner not timed"
      figure "$check slack $corner" none
    } else {
      if {$slack < 0} {
        lappend failures "$check at $corner [format %.1f $slack] ps"
      }
      figure "$check slack $corner" [format "%.1f ps" $slack]
    }
  }
}

# Verdict on the last line
set channel [open $reports/signoff.txt w]
foreach line $lines {
  puts $channel $line
}
if {[llength $failures] == 0} {
  puts $channel "result pass"
} else {
  puts $channel "result fail: [join $failures {, }]"
}
close $channel
