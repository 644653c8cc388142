set top $::env(ELAB_TOP)
set overrides {}
foreach setting $::env(ELAB_PARAMS) {
  lappend overrides -G $setting
}

yosys read_slang -f $::env(ELAB_FILELIST) --top $top {*}$overrides
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# The frontend gives the locals of functions and shared loop variables latches or several
# drivers, though nothing reads them after the statement that writes them. opt removes
# them, so the checks below see only logic that is read.
yosys opt

# logic loops, undriven and multiply driven nets
yosys check -assert

# no latch is intended anywhere
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
