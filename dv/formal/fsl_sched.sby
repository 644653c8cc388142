[tasks]
prove
bmc
cover
cover_two

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 34
cover: mode cover
cover: depth 36
cover_two: mode cover
cover_two: depth 60

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices
cover_two: smtbmc yices

[script]
prove: read_slang -I. --top fsl_sched_formal fsl_fifo.v fsl_ram_1r1w.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_late.v fsl_sched_latency_free.sv fsl_sched_formal.sv
bmc: read_slang -I. --top fsl_sched_formal fsl_fifo.v fsl_ram_1r1w.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_late.v fsl_sched_latency_free.sv fsl_sched_formal.sv
cover: read_slang -I. --top fsl_sched_formal fsl_fifo.v fsl_ram_1r1w.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_late.v fsl_sched_latency_free.sv fsl_sched_formal.sv
cover_two: read_slang -I. --top fsl_sched_formal -G MAX_JOBS=4 -G INVARIANTS=0 -G COVERS=2 fsl_fifo.v fsl_ram_1r1w.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_late.v fsl_sched_latency_free.sv fsl_sched_formal.sv
prep -top fsl_sched_formal
check -assert
flatten
prove: memory_map
~prove: memory_map t:$mem_v2 r:SIZE<64 %i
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
