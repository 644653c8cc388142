[tasks]
prove: proof dec_checks
bmc: bounded dec_properties
cover: reach dec_covers
prove_enc: proof enc_checks
cover_enc: reach_enc enc_covers
prove_enc_rule: proof rule_checks
bmc_enc_rule: bounded rule_properties
cover_enc_rule: reach_rule rule_covers

[options]
proof: mode prove
proof: depth 3
bounded: mode bmc
bounded: depth 16
reach: mode cover
reach: depth 24
reach_enc: mode cover
reach_enc: depth 30
reach_rule: mode cover
reach_rule: depth 30

[engines]
proof: smtbmc bitwuzla
proof: abc pdr
bounded: abc bmc3
reach: btor btormc
reach_enc: btor btormc
reach_rule: btor btormc

[script]
dec_checks: read_slang -I. --top fsl_ring_cpl_formal -G COVERS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_cpl_formal.sv
dec_properties: read_slang -I. --top fsl_ring_cpl_formal -G COVERS=0 -G INVARIANTS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_cpl_formal.sv
dec_covers: read_slang -I. --top fsl_ring_cpl_formal fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_cpl_formal.sv
enc_checks: read_slang -I. --top fsl_ring_cpl_formal -G ENCODER=1 -G ENGINES=1 -G ENC_RULE=0 -G COVERS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_cpl_formal.sv
enc_covers: read_slang -I. --top fsl_ring_cpl_formal -G ENCODER=1 -G ENGINES=1 -G ENC_RULE=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_cpl_formal.sv
rule_checks: read_slang -I. --top fsl_ring_cpl_formal -G ENCODER=1 -G ENGINES=1 -G COVERS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_cpl_formal.sv
rule_properties: read_slang -I. --top fsl_ring_cpl_formal -G ENCODER=1 -G ENGINES=1 -G COVERS=0 -G INVARIANTS=0 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_cpl_formal.sv
rule_covers: read_slang -I. --top fsl_ring_cpl_formal -G ENCODER=1 -G ENGINES=1 fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_dma_slice.v fsl_dma_record.v fsl_sched_record.v fsl_ring_cpl_formal.sv
prep -top fsl_ring_cpl_formal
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
rtl/job/fsl_dma_slice.v
rtl/job/fsl_dma_record.v
rtl/job/fsl_sched_record.v
dv/formal/fsl_ring_records.svh
dv/formal/fsl_ring_cpl_formal.sv
