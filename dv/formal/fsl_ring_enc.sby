[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: btor btormc

[script]
read_slang -I. --top fsl_ring_enc_formal fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma.v fsl_dma_fetch.v fsl_dma_record.v fsl_sched_record.v fsl_ring_enc_formal.sv
prep -top fsl_ring_enc_formal
# the record fields that the harness ties to zero are dropped from the result
# queues before sby gives every uninitialized flop a free start value. only
# the bmc task does this, because btormc ran slower on the reduced design
bmc: memory_map
bmc: opt -fast
bmc: simplemap t:$*dff*
bmc: opt -fast

[files]
rtl/fsl_defs.vh
rtl/common/fsl_fifo.v
rtl/common/fsl_ram_1r1w.v
rtl/job/fsl_regs.v
rtl/job/fsl_regs_credit.v
rtl/job/fsl_regs_irq.v
rtl/job/fsl_regs_ring.v
rtl/job/fsl_dma.v
rtl/job/fsl_dma_fetch.v
rtl/job/fsl_dma_record.v
rtl/job/fsl_sched_record.v
dv/formal/fsl_ring_enc_formal.sv
