set top $::env(SYNTH_TOP)
set out $::env(SYNTH_DIR)

foreach lib [concat $::env(SYNTH_CELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
# the mapped parts that synthesis listed, and linking flattens the hierarchy
set part_list [open $out/parts.txt]
foreach netlist [split [string trim [read $part_list]] \n] {
  if {$netlist ne ""} {
    read_verilog $netlist
  }
}
close $part_list
read_verilog $out/netlist.v
link_design $top
read_sdc syn/fsl.sdc

# Before placement there are no parasitics, so delays come from pin loads and the
# buffering that synthesis put in. Hold is reported at the slow corner only.
set timing $out/timing.txt
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 > $timing
report_checks -path_delay min -group_path_count 2 -digits 1 >> $timing
report_wns -digits 1 >> $timing
report_tns -digits 1 >> $timing
report_worst_slack -min -digits 1 >> $timing
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $timing

proc endpoint_name {pin} {
  if {[$pin is_top_level_port]} {
    return "[get_full_name $pin] (port)"
  }
  return "[get_full_name $pin] ([get_property [$pin instance] ref_name])"
}

# slack in ps, start, end and the number of cells between them
proc worst_path {args} {
  set path_end [lindex [find_timing_paths -path_delay max -group_path_count 1 {*}$args] 0]
  if {$path_end eq ""} {
    return {}
  }
  set pins [[$path_end path] pins]
  set start [get_property $path_end startpoint]
  set depth 0
  foreach pin [lrange $pins 0 [expr {[lsearch -exact $pins $start] - 1}]] {
    if {![$pin is_top_level_port] && [$pin is_driver]} {
      incr depth
    }
  }
  return [list [format %.1f [expr {[$path_end slack] * 1e12}]] [endpoint_name $start] \
            [endpoint_name [get_property $path_end endpoint]] $depth]
}

set worst [worst_path]
if {$worst eq {}} {
  error "no constrained path in $top"
}
set internal [worst_path -from [all_registers] -to [all_registers]]

# cells from each input port to the endpoint of its worst setup path
set input_depth -1
set input_start {}
set depth_file [open $out/input_depth.txt w]
foreach port [all_inputs -no_clocks] {
  set path_end [lindex [find_timing_paths -path_delay max -from $port -group_path_count 1] 0]
  if {$path_end eq ""} {
    continue
  }
  set depth 0
  foreach pin [[$path_end path] pins] {
    if {![$pin is_top_level_port] && [$pin is_driver]} {
      incr depth
    }
  }
  puts $depth_file "$depth [get_full_name $port] -> [endpoint_name [get_property $path_end endpoint]]"
  if {$depth > $input_depth} {
    set input_depth $depth
    set input_start [get_full_name $port]
  }
}
close $depth_file

# ten worst endpoints
set worst_ends {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1] {
  lappend worst_ends [list [expr {[$path_end slack] * 1e12}] \
                        [endpoint_name [get_property $path_end startpoint]] \
                        [endpoint_name [get_property $path_end endpoint]]]
}
set paths [open $out/paths.txt w]
foreach entry [lrange [lsort -real -index 0 $worst_ends] 0 9] {
  puts $paths [format "%.1f %s -> %s" {*}$entry]
}
close $paths

# counts of leaf cells
set macros 0
set cells 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  incr cells
  if {[string match fake* [get_property $cell ref_name]]} {
    incr macros
  }
}
set flops [expr {[llength [all_registers -cells]] - $macros}]

set summary [open $out/summary.txt w]
puts $summary "cells = $cells"
puts $summary "flops = $flops"
puts $summary "macros = $macros"
puts $summary "setup_tns_ps = [format %.1f [sta::total_negative_slack -max]]"
puts $summary "hold_slack_ps = [format %.1f [sta::worst_slack -min]]"
puts $summary "setup_slack_ps = [lindex $worst 0]"
puts $summary "worst_start = [lindex $worst 1]"
puts $summary "worst_end = [lindex $worst 2]"
puts $summary "worst_depth = [lindex $worst 3]"
puts $summary "input_depth = $input_depth"
puts $summary "input_start = $input_start"
if {$internal ne {}} {
  puts $summary "reg_slack_ps = [lindex $internal 0]"
  puts $summary "reg_start = [lindex $internal 1]"
  puts $summary "reg_end = [lindex $internal 2]"
  puts $summary "reg_depth = [lindex $internal 3]"
}
close $summary
