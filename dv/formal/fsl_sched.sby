[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 31
cover: mode cover
cover: depth 36

[engines]
bmc: abc bmc3
cover: btor btormc

[script]
read_slang -I. --top fsl_sched_formal fsl_fifo.v fsl_ram_1r1w.v fsl_dec_seq.v fsl_sched.v fsl_sched_admit.v fsl_sched_engine.v fsl_sched_later.v fsl_sched_launch.v fsl_sched_parse.v fsl_sched_queue.v fsl_sched_record.v fsl_sched_stamp.v fsl_sched_timer.v fsl_sched_latency_free.sv fsl_schedule_legal.sv fsl_sched_formal.sv
prep -top fsl_sched_formal
# small register arrays become flops, the 64-entry queue and pending stores stay arrays
flatten
memory_map t:$mem_v2 r:SIZE<64 %i

[files]
rtl/fsl_defs.vh
rtl/common/fsl_fifo.v
rtl/common/fsl_ram_1r1w.v
rtl/dec/fsl_dec_seq.v
rtl/job/fsl_sched.v
rtl/job/fsl_sched_admit.v
rtl/job/fsl_sched_engine.v
rtl/job/fsl_sched_later.v
rtl/job/fsl_sched_launch.v
rtl/job/fsl_sched_parse.v
rtl/job/fsl_sched_queue.v
rtl/job/fsl_sched_record.v
rtl/job/fsl_sched_stamp.v
rtl/job/fsl_sched_timer.v
dv/formal/fsl_cost.svh
dv/formal/fsl_schedule_legal.sv
dv/formal/fsl_sched_latency_free.sv
dv/formal/fsl_sched_formal.sv
