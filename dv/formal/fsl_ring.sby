[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: btor btormc

[script]
prove: read_slang -I. --top fsl_ring_formal -G COVERS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma.v fsl_dma_fetch.v fsl_dma_record.v fsl_sched_record.v fsl_ring_formal.sv
bmc: read_slang -I. --top fsl_ring_formal -G COVERS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma.v fsl_dma_fetch.v fsl_dma_record.v fsl_sched_record.v fsl_ring_formal.sv
cover: read_slang -I. --top fsl_ring_formal fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma.v fsl_dma_fetch.v fsl_dma_record.v fsl_sched_record.v fsl_ring_formal.sv
prep -top fsl_ring_formal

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
dv/formal/fsl_ring_formal.sv
