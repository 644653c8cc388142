# The flow's own metrics give one worst slack over both corners, so each corner is
# reported here with its worst path and the insertion delay of its clock tree, which the
# SDC's port delays assume.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] 0]
    if {$path_end eq ""} {
      error "no $check path at corner $corner"
    }
    puts $report [format "%s %s %.1f %s %s" $corner $check [expr {[$path_end slack] * 1e12}] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  # a unit without a flop has no clock tree
  if {[llength [all_registers]] == 0} {
    puts $report "$corner latency none none"
    continue
  }
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -digits 1
  set latency [sta::redirect_string_end]
  if {![regexp {rise -> rise.*?\n\s*([-0-9.]+)\s+([-0-9.]+) latency} $latency -> low high]} {
    error "no clock latency at corner $corner"
  }
  puts $report "$corner latency $low $high"
}

# signal nets with more than one pin and no wire
set unrouted 0
set block [ord::get_db_block]
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set wire [$net getWire]
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && ($wire eq "NULL" || $wire eq "")} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# the resizer names every hold buffer it inserts hold<n>
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[string match hold* [$inst getName]]} {
    incr hold_buffers
  }
}
puts $report "hold_buffers $hold_buffers"
close $report
