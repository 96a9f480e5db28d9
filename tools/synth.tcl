# gatesyn tools/synth.tcl OUT_DIR THREADS [TOP]
# slow corner of ASAP7, RVT cells, macros as Liberty black boxes

lassign $argv out_dir threads top
if {$out_dir eq ""} {
  set out_dir build/synth
}
if {$threads eq ""} {
  set threads 4
}
if {$top eq ""} {
  set top ftb_top
}
file mkdir $out_dir

set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros {fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64}

# cell libraries first, since the first sets the time unit
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
foreach macro $macros {
  lappend libs $lib_dir/$macro.lib
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

set_thread_count $threads
set_design_rules -same_polarity

# flop arrays such as the encoder output buffer pass, larger arrays must sit in macros
set_memory_limit 16384

# sources as the macro build lists them
proc list_sources {file_list} {
  set sources {}
  set channel [open $file_list]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {[string match "-f *" $line]} {
      lappend sources {*}[list_sources [string trim [string range $line 3 end]]]
    } elseif {[string match "*.sv" $line]} {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

# the macro simulation models stay instances, timed from their Liberty
set read_options [list -top $top]
lappend read_options -include rtl -define FTB_ASAP7_MACROS -define FTB_NO_ASSERT -ignore_assertions
foreach macro $macros {
  lappend read_options -blackbox $macro
}
read_rtl {*}$read_options [list_sources rtl/ftb_macro.f]
read_sdc syn/ftb_top.sdc

# aim below the period: left at 1, the slack the layout estimate leaves is spent on
# area and every meeting stage reads negative in report_checks before buffering
set_layout_estimate -figures {aim 0.93}

synthesize -effort medium

# raw reports
report_results > $out_dir/results.txt
report_checks -group_path_count 20 -format full -as_given > $out_dir/paths.txt
report_checks -group_path_count 20 -format end -as_given > $out_dir/ends.txt
report_design_area > $out_dir/area.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt

# unit of a flat name is its top-level instance without an index, or the top itself
proc unit_of {name} {
  set dot [string first . $name]
  if {$dot < 0} {
    return top
  }
  regsub {\[[0-9]+\]$} [string range $name 0 [expr {$dot - 1}]] {} unit
  return $unit
}

proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# flops per unit, macros left out
set flops [dict create]
foreach register [all_registers] {
  if {[lsearch -exact $macros [get_property $register ref_name]] < 0} {
    dict incr flops [unit_of [get_full_name $register]]
  }
}

# worst path ending in each unit
set unit_paths [open $out_dir/unit_paths.txt w]
close $unit_paths
set units [lsearch -all -inline -not -exact [lsort [dict keys $flops]] top]
foreach unit $units {
  set cells [get_cells -quiet [string map {\[ \\[ \] \\]} $unit].*]
  if {[llength $cells] == 0} {
    set cells [get_cells [string map {\[ \\[ \] \\]} $unit]\\\[*]
  }
  report_checks -group_path_count 1 -format full -as_given -to $cells >> $out_dir/unit_paths.txt
}

# a unit synthesized alone keeps its registers in the top
if {[llength $units] == 0} {
  report_checks -group_path_count 1 -format full -as_given >> $out_dir/unit_paths.txt
}

# summary
set summary [open $out_dir/report.txt w]
set results [read_text $out_dir/results.txt]
puts $summary "Synthesis of $top, ASAP7 RVT slow corner, macros from Liberty\n"
puts $summary "== totals"
foreach key {cells registers area {worst slack} {total negative slack}} {
  if {![regexp -line "^$key (\\S+)$" $results -> value]} {
    error "results lack $key"
  }
  puts $summary [format "%-22s %s" $key $value]
}

puts $summary "\n== worst 20 setup endpoints, by unit"
set ends {}
foreach line [split [read_text $out_dir/ends.txt] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
    lappend ends [list [unit_of $end] $slack $start $end]
  }
}
if {[llength $ends] == 0} {
  error "no endpoints in ends.txt"
}
foreach entry [lsort -index 0 $ends] {
  lassign $entry unit slack start end
  puts $summary [format "%-12s %10s  %s -> %s" $unit $slack $start $end]
}

puts $summary "\n== worst path per unit (unit of the endpoint)"
set unit_count 0
foreach line [split [read_text $out_dir/unit_paths.txt] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (\S+)$} $line -> end slack]} {
    set pending [list [unit_of $end] $slack $end]
  } elseif {[regexp {^Startpoint (\S+),} $line -> start]} {
    lassign $pending unit slack end
    puts $summary [format "%-12s %10s  %s -> %s" $unit $slack $start $end]
    incr unit_count
  }
}
if {$unit_count == 0} {
  error "no unit paths in unit_paths.txt"
}

puts $summary "\n== flops per unit"
set total 0
foreach unit [lsort [dict keys $flops]] {
  puts $summary [format "%-12s %8d" $unit [dict get $flops $unit]]
  incr total [dict get $flops $unit]
}
puts $summary [format "%-12s %8d" total $total]

puts $summary "\n== macros"
set macro_total 0
set usage [read_text $out_dir/cells.txt]
foreach macro $macros {
  set count 0
  regexp -line "^\\s*(\\d+)\\s+\\S+\\s+$macro\\s*$" $usage -> count
  puts $summary [format "%-20s %6d" $macro $count]
  incr macro_total $count
}
if {$macro_total == 0 && $top eq "ftb_top"} {
  error "no macros in cells.txt"
}
puts $summary [format "%-20s %6d" total $macro_total]

puts $summary "\n== arrays built from flops"
puts -nonewline $summary [read_text $out_dir/memories.txt]
close $summary

# every section must be present and filled
set text [read_text $out_dir/report.txt]
set sections {totals {worst 20 setup endpoints} {worst path per unit} {flops per unit}}
if {$top eq "ftb_top"} {
  lappend sections macros
}
foreach section $sections {
  if {![regexp "== $section\[^\n\]*\n\\S" $text]} {
    error "report section missing or empty: $section"
  }
}

write_netlist -flat $out_dir/$top.v
