set top $::env(SYNTH_TOP)
set out $::env(SYNTH_DIR)
set cell_libs $::env(SYNTH_CELL_LIBS)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set platform $::env(FLOW_HOME)/platforms
set memory_max_bits 4096

# SYNTH_HIER keeps the hierarchy, and abc maps each module on its own. SYNTH_PARTS names
# units already mapped by their own runs: module, run folder and that run's parameters.
set hier [expr {[info exists ::env(SYNTH_HIER)] && $::env(SYNTH_HIER) ne "0"}]
set parts {}
if {[info exists ::env(SYNTH_PARTS)]} {
  set parts $::env(SYNTH_PARTS)
}

set sdc [open syn/fsl.sdc]
if {![regexp {set clock_period\s+([0-9.]+)} [read $sdc] -> clock_period]} {
  error "syn/fsl.sdc sets no clock_period"
}
close $sdc

# the platform's dont-use list: the smallest drive strengths, scan flops and clock gates
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
set seq_lib [lsearch -inline $cell_libs *SEQ*]

# cells, macros and mapped parts as black boxes. A module mapped by several part runs,
# one per parameter set, gets each run's black box and netlist under the name
# <module>_<run>.
foreach lib [concat $cell_libs $macro_libs] {
  yosys read_liberty -overwrite -setattr liberty_cell -lib $lib
}
set part_runs [dict create]
foreach {part dir params} $parts {
  dict lappend part_runs $part $dir
}
set part_type [dict create]
foreach {part dir params} $parts {
  yosys read_verilog -lib $dir/ports.v
  if {[llength [dict get $part_runs $part]] > 1} {
    dict set part_type $dir ${part}_[file tail $dir]
    yosys rename $part [dict get $part_type $dir]
  } else {
    dict set part_type $dir $part
  }
}

set overrides {}
foreach setting $::env(SYNTH_PARAMS) {
  lappend overrides -G $setting
}
set frontend_args {}
if {$hier} {
  lappend frontend_args --keep-hierarchy
}
foreach part [dict keys $part_runs] {
  lappend frontend_args --blackboxed-module $part
}
yosys read_slang -D SYNTHESIS -D FSL_ASAP7_MACROS -f $::env(SYNTH_FILELIST) --top $top \
  {*}$frontend_args {*}$overrides

# Every instance of a part must have the parameter values of one of that module's part
# runs, and binds to that run's black box. The frontend lists every parameter on the
# instance, and all are then dropped.
proc select_list {args} {
  set text [string trim [yosys tee -q -s result.string select -list {*}$args]]
  if {$text eq ""} {
    return {}
  }
  return [split $text \n]
}
foreach {part dir params} $parts {
  set filters {}
  foreach setting $params {
    lassign [split $setting =] name value
    lappend filters r:$name=$value %i
  }
  if {[llength [select_list t:$part {*}$filters]] == 0} {
    error "no instance of $part in $top has the parameters {$params} of $dir"
  }
  if {[dict get $part_type $dir] ne $part} {
    yosys chtype -set [dict get $part_type $dir] t:$part {*}$filters
  }
}
foreach part [dict keys $part_runs] {
  set left [list t:$part]
  foreach {other dir params} $parts {
    if {$other eq $part && [dict get $part_type $dir] eq $part} {
      lappend left t:$part
      foreach setting $params {
        lassign [split $setting =] name value
        lappend left r:$name=$value %i
      }
      lappend left %d
    }
  }
  set stray [select_list {*}$left]
  if {[llength $stray] > 0} {
    error "$stray: parameters of no part run of $part ([dict get $part_runs $part])"
  }
}
foreach type [lsort -unique [dict values $part_type]] {
  set names {}
  foreach line [split [yosys tee -q -s result.string dump t:$type] \n] {
    if {[regexp {^\s*parameter (?:signed )?\\(\S+) } $line -> name]} {
      lappend names $name
    }
  }
  foreach name [lsort -unique $names] {
    yosys setparam -unset $name t:$type
  }
}

# sta links a renamed part from a copy of its netlist
set part_list [open $out/parts.txt w]
foreach {part dir params} $parts {
  set type [dict get $part_type $dir]
  if {$type eq $part} {
    puts $part_list $dir/netlist.v
  } else {
    exec sed "s/^module ${part}(/module ${type}(/" $dir/netlist.v > $out/$type.v
    puts $part_list $out/$type.v
  }
}
close $part_list
yosys hierarchy -check -top $top

# A net with two drivers or none at this point makes the mapped netlist differ from the
# RTL, so make synth fails the unit on any problem found here, and stops on a latch. The
# first opt removes the unread locals of functions and loops that the frontend gives
# several drivers.
yosys proc
if {!$hier} {
  yosys flatten
}
yosys opt
yosys tee -q -o $out/check.txt check
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}

set synth_args [list -top $top -noabc -extra-map $platform/common/lcu_kogge_stone.v]
if {!$hier} {
  lappend synth_args -flatten
}
yosys synth -run :fine {*}$synth_args

# The flow refuses a writable memory over this size, so the RAM wrappers must have taken
# every one. A constant table has no write port and becomes logic.
foreach memory [yosys tee -q -s result.string select -list t:\$mem_v2] {
  regexp {^([^/]+)/(.+)$} $memory -> module cell
  set bits [expr {[rtlil::get_param -uint $module $cell WIDTH] *
                  [rtlil::get_param -uint $module $cell SIZE]}]
  set writes [rtlil::get_param -uint $module $cell WR_PORTS]
  if {$writes > 0 && $bits > $memory_max_bits} {
    error "memory $memory of $bits bits is not behind a macro"
  }
}

yosys synth -run fine: {*}$synth_args
yosys opt -purge

# name every flop after the register it holds
yosys rename -wire t:*DFF*

yosys dfflibmap -liberty $seq_lib {*}$dont_use
yosys opt
yosys setundef -zero

# abc maps each module on its own
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use \
  -constr $out/abc.constr -D $clock_period

yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y

yosys check -assert -mapped
yosys tee -o $out/stat.txt stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v

# the ports, for a run that takes this unit as a mapped part
yosys tee -q -o $out/ports.v portlist -m $top
