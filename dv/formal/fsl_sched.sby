[tasks]
prove: proof whole
bmc: bounded whole
cover: reach whole_covers
cover_two: reach_two two_covers
contract: contract_bounded decision
contract_cover: contract_reach decision_covers

[options]
proof: mode prove
proof: depth 8
bounded: mode bmc
bounded: depth 34
reach: mode cover
reach: depth 36
reach_two: mode cover
reach_two: depth 60
contract_bounded: mode bmc
contract_bounded: depth 24
contract_reach: mode cover
contract_reach: depth 24

[engines]
proof: smtbmc yices
proof: abc pdr
bounded: smtbmc yices
reach: smtbmc yices
reach_two: smtbmc yices
contract_bounded: abc bmc3
contract_reach: btor btormc

[script]
whole: read_slang -I. --top fsl_sched_formal -G COVERS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_late.v fsl_sched_latency_free.sv fsl_sched_formal.sv
whole_covers: read_slang -I. --top fsl_sched_formal fsl_fifo.v fsl_ram_1r1w.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_late.v fsl_sched_latency_free.sv fsl_sched_formal.sv
two_covers: read_slang -I. --top fsl_sched_formal -G MAX_JOBS=4 -G INVARIANTS=0 -G COVERS=2 fsl_fifo.v fsl_ram_1r1w.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_late.v fsl_sched_latency_free.sv fsl_sched_formal.sv
decision: read_slang -I. --top fsl_sched_formal -G MAX_JOBS=4 -G INVARIANTS=0 -G ORDER=0 -G RECORDS=0 -G COVERS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_late.v fsl_sched_latency_free.sv fsl_sched_formal.sv
decision_covers: read_slang -I. --top fsl_sched_formal -G MAX_JOBS=4 -G INVARIANTS=0 -G ORDER=0 -G RECORDS=0 -G COVERS=3 fsl_fifo.v fsl_ram_1r1w.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_late.v fsl_sched_latency_free.sv fsl_sched_formal.sv
prep -top fsl_sched_formal
check -assert
flatten
proof: memory_map
~proof: memory_map t:$mem_v2 r:SIZE<64 %i
opt -fast

[files]
rtl/fsl_defs.vh
rtl/common/fsl_fifo.v
rtl/common/fsl_ram_1r1w.v
rtl/job/fsl_sched.v
rtl/job/fsl_sched_admit.v
rtl/job/fsl_sched_engine.v
rtl/job/fsl_sched_later.v
rtl/job/fsl_sched_late.v
rtl/job/fsl_sched_launch.v
rtl/job/fsl_sched_parse.v
rtl/job/fsl_sched_queue.v
rtl/job/fsl_sched_record.v
rtl/job/fsl_sched_stamp.v
rtl/job/fsl_sched_timer.v
dv/formal/fsl_sched_latency_free.sv
dv/formal/fsl_sched_formal.sv
