[tasks]
prove
prove_short
cover
cover_full

[options]
prove: mode prove
prove: depth 2
prove_short: mode prove
prove_short: depth 2
cover: mode cover
cover: depth 26
cover_full: mode cover
cover_full: depth 30

[engines]
prove: smtbmc bitwuzla
prove_short: smtbmc bitwuzla
prove_short: abc pdr
cover: btor btormc
cover_full: btor btormc

[script]
prove: read_slang -I. --top fsl_sched_decide_formal -G COVERS=0 fsl_sched_timer.v fsl_sched_admit.v fsl_sched_late.v fsl_sched_stamp.v fsl_sched_later.v fsl_sched_decide_formal.sv
prove_short: read_slang -I. --top fsl_sched_decide_formal -G C_SCH=6 -G COVERS=0 fsl_sched_timer.v fsl_sched_admit.v fsl_sched_late.v fsl_sched_stamp.v fsl_sched_later.v fsl_sched_decide_formal.sv
cover: read_slang -I. --top fsl_sched_decide_formal -G C_SCH=6 -G INVARIANTS=0 fsl_sched_timer.v fsl_sched_admit.v fsl_sched_late.v fsl_sched_stamp.v fsl_sched_later.v fsl_sched_decide_formal.sv
cover_full: read_slang -I. --top fsl_sched_decide_formal -G C_SCH=6 -G INVARIANTS=0 -G COVERS=2 fsl_sched_timer.v fsl_sched_admit.v fsl_sched_late.v fsl_sched_stamp.v fsl_sched_later.v fsl_sched_decide_formal.sv
prep -top fsl_sched_decide_formal
flatten
memory_map
opt -fast

[files]
rtl/fsl_defs.vh
rtl/job/fsl_sched_timer.v
rtl/job/fsl_sched_admit.v
rtl/job/fsl_sched_late.v
rtl/job/fsl_sched_stamp.v
rtl/job/fsl_sched_later.v
dv/formal/fsl_sched_decide_formal.sv
