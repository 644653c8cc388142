// top: fsl_fifo
// top: fsl_fifo WIDTH=72 DEPTH=64
// top: fsl_ram_sp
// top: fsl_ram_1r1w
// top: fsl_ram_sp_packed
+incdir+rtl
rtl/common/fsl_ram_sp.v
rtl/common/fsl_ram_sp_packed.v
rtl/common/fsl_ram_1r1w.v
rtl/common/fsl_fifo.v
