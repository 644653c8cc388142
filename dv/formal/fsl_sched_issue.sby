[tasks]
prove
prove_four
bmc
cover

[options]
prove: mode prove
prove: depth 3
prove_four: mode prove
prove_four: depth 3
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
prove: abc pdr
prove_four: smtbmc bitwuzla
prove_four: abc pdr
bmc: abc bmc3
cover: btor btormc

[script]
prove: read_slang -I. --top fsl_sched_issue_formal -G CYCLE_W=8 -G DEPTH=2 -G COVERS=0 fsl_fifo.v fsl_sched_launch.v fsl_sched_later.v fsl_sched_engine.v fsl_sched_issue_formal.sv
prove_four: read_slang -I. --top fsl_sched_issue_formal -G CYCLE_W=8 -G DEPTH=4 -G COVERS=0 fsl_fifo.v fsl_sched_launch.v fsl_sched_later.v fsl_sched_engine.v fsl_sched_issue_formal.sv
bmc: read_slang -I. --top fsl_sched_issue_formal -G CYCLE_W=8 -G DEPTH=2 -G COVERS=0 -G INVARIANTS=0 fsl_fifo.v fsl_sched_launch.v fsl_sched_later.v fsl_sched_engine.v fsl_sched_issue_formal.sv
cover: read_slang -I. --top fsl_sched_issue_formal -G CYCLE_W=8 -G DEPTH=2 fsl_fifo.v fsl_sched_launch.v fsl_sched_later.v fsl_sched_engine.v fsl_sched_issue_formal.sv
prep -top fsl_sched_issue_formal

[files]
rtl/fsl_defs.vh
rtl/common/fsl_fifo.v
rtl/job/fsl_sched_launch.v
rtl/job/fsl_sched_later.v
rtl/job/fsl_sched_engine.v
dv/formal/fsl_sched_issue_formal.sv
