[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: btor btormc

[script]
read_slang -I. --top fsl_ring_room_formal fsl_fifo.v fsl_ram_1r1w.v fsl_regs.v fsl_regs_credit.v fsl_regs_irq.v fsl_regs_ring.v fsl_ring_room_formal.sv
prep -top fsl_ring_room_formal

[files]
rtl/fsl_defs.vh
rtl/common/fsl_fifo.v
rtl/common/fsl_ram_1r1w.v
rtl/job/fsl_regs.v
rtl/job/fsl_regs_credit.v
rtl/job/fsl_regs_irq.v
rtl/job/fsl_regs_ring.v
dv/formal/fsl_ring_room_formal.sv
