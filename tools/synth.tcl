# gatesyn script: ASAP7 slow corner, RVT cells, macros as Liberty black boxes

# Arguments: TOP RTL_LIST MACRO_LIST SDC OUT_DIR. Only the names of the
# macro models are used, to find each macro's views.
lassign $argv top rtl_list macro_list sdc out_dir

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

proc list_words {path} {
  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
      lappend words $line
    }
  }
  close $channel
  return $words
}

set macros {}
foreach model [list_words $macro_list] {
  lappend macros [file rootname [file tail $model]]
}

# Libraries
# Standard cells first, since the first library sets the units (ps).
read_liberty \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Same barred cells as the layout platform
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}

set_thread_count 2

# Design
set_design_rules -same_polarity
read_rtl -top $top {*}[list_words $rtl_list]
read_sdc $sdc

# Build with 10% of late derate as room for what layout loses, then report
# against the constraints alone. The inner stages guide the equivalence check.
set_timing_derate -late 1.10
synthesize -stages $out_dir/stages
unset_timing_derate

# Results
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 10 -digits 1 > $out_dir/paths.txt
report_checks -path_count 200 -format end -digits 1 > $out_dir/ends.txt
report_check_types -digits 1 > $out_dir/design_rules.txt

# Summary
set cells [get_cells *]
set macro_cells [get_cells -filter "is_macro == true" *]
set cell_area 0.0
set macro_area 0.0
foreach cell $cells {
  set cell_area [expr {$cell_area + [get_property $cell area]}]
}
foreach cell $macro_cells {
  set macro_area [expr {$macro_area + [get_property $cell area]}]
}
set slack [worst_slack -max]
set tns [total_negative_slack -max]

set summary [open $out_dir/summary.txt w]
puts $summary [format "top                 %s" $top]
puts $summary [format "standard cells      %d" [expr {[llength $cells] - [llength $macro_cells]}]]
puts $summary [format "macros              %d" [llength $macro_cells]]
puts $summary [format "standard cell area  %.1f um2" [expr {$cell_area - $macro_area}]]
puts $summary [format "macro area          %.1f um2" $macro_area]
puts $summary [format "total area          %.1f um2" $cell_area]
puts $summary [format "worst setup slack   %.1f ps" $slack]
puts $summary [format "total neg. slack    %.1f ps" $tns]
close $summary

# Pass only with every report written and every path met
foreach report {results cells estimate paths ends} {
  if {[file size $out_dir/$report.txt] == 0} {
    puts stderr "synthesis report $report.txt is empty"
    exit 1
  }
}
if {$slack >= 1e29} {
  puts stderr "no timed path"
  exit 1
}
if {$slack < 0} {
  puts stderr [format "setup slack %.1f ps at %s" $slack $top]
  exit 1
}
