set top $::env(SYNTH_TOP)
set out $::env(SYNTH_DIR)
set cell_libs $::env(SYNTH_CELL_LIBS)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set platform $::env(FLOW_HOME)/platforms
set memory_max_bits 4096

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

# cells and macros as black boxes
foreach lib [concat $cell_libs $macro_libs] {
  yosys read_liberty -overwrite -setattr liberty_cell -lib $lib
}

set overrides {}
foreach setting $::env(SYNTH_PARAMS) {
  lappend overrides -G $setting
}
yosys read_slang -D SYNTHESIS -D FSL_ASAP7_MACROS -f $::env(SYNTH_FILELIST) --top $top \
  {*}$overrides
yosys hierarchy -check -top $top

# A net with two drivers or none at this point makes the mapped netlist differ from the
# RTL, so make synth fails the unit on any problem found here, and stops on a latch. The
# first opt removes the unread locals of functions and loops that the frontend gives
# several drivers.
yosys proc
yosys flatten
yosys opt
yosys tee -q -o $out/check.txt check
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}

set synth_args [list -top $top -noabc -extra-map $platform/common/lcu_kogge_stone.v]
yosys synth -flatten -run :fine {*}$synth_args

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
