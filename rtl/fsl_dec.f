// top: fsl_dec
// top: fsl_dec DEC_N_MAX=1024 DEC_UPLINK=1
// top: fsl_dec DEC_N_MAX=32 LIST_SIZE=2
// top: fsl_dec DEC_N_MAX=32 LIST_SIZE=4
+incdir+rtl
rtl/common/fsl_ram_sp.v
rtl/common/fsl_ram_1r1w.v
rtl/common/fsl_fifo.v
rtl/dec/fsl_dec_seq.v
rtl/dec/fsl_dec_chbuf.v
rtl/dec/fsl_pe_path.v
rtl/dec/fsl_pe_node.v
rtl/dec/fsl_pe_cross.v
rtl/dec/fsl_pe.v
rtl/dec/fsl_psum.v
rtl/dec/fsl_path_sel.v
rtl/dec/fsl_path.v
rtl/dec/fsl_crc_rom.v
rtl/dec/fsl_crc_table.v
rtl/dec/fsl_crc_out.v
rtl/dec/fsl_crc_store.v
rtl/dec/fsl_crc.v
rtl/dec/fsl_dec.v
