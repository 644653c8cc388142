[tasks]
prove: proof invariants
bmc: bounded properties
cover: reach covers
cover_fetch: reach_fetch fetch_covers

[options]
proof: mode prove
proof: depth 3
bounded: mode bmc
bounded: depth 17
reach: mode cover
reach: depth 30
reach_fetch: mode cover
reach_fetch: depth 24

[engines]
proof: smtbmc yices
proof: abc pdr
bounded: abc bmc3
reach: btor btormc
reach_fetch: btor btormc

[script]
invariants: read_slang -I. --top fsl_ring_formal -G ENCODER=1 -G ENGINES=1 -G SIZE_MAX=1 -G COVERS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma.v fsl_dma_fetch.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_formal.sv
properties: read_slang -I. --top fsl_ring_formal -G ENCODER=1 -G ENGINES=1 -G SIZE_MAX=1 -G COVERS=0 -G INVARIANTS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma.v fsl_dma_fetch.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_formal.sv
covers: read_slang -I. --top fsl_ring_formal -G ENCODER=1 -G ENGINES=1 -G SIZE_MAX=1 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma.v fsl_dma_fetch.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_formal.sv
fetch_covers: read_slang -I. --top fsl_ring_formal -G COVERS=2 -G INVARIANTS=0 -G ENCODER=1 -G ENGINES=1 -G SIZE_MAX=1 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma.v fsl_dma_fetch.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_formal.sv
prep -top fsl_ring_formal
memory_map
opt -full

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
rtl/job/fsl_dma_slice.v
rtl/job/fsl_dma_record.v
rtl/job/fsl_sched_record.v
dv/formal/fsl_ring_records.svh
dv/formal/fsl_ring_formal.sv
