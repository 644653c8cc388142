// top: fsl_enc_front
+incdir+rtl
rtl/common/fsl_ram_1r1w.v
rtl/common/fsl_fifo.v
rtl/dec/fsl_rel_rom.v
rtl/dec/fsl_il_rom.v
rtl/dec/fsl_construct_prefrozen.v
rtl/dec/fsl_construct_walk.v
rtl/dec/fsl_construct_pi.v
rtl/dec/fsl_construct_leaf.v
rtl/dec/fsl_construct_class.v
rtl/dec/fsl_construct_dfs.v
rtl/dec/fsl_construct.v
rtl/enc/fsl_enc_crc.v
rtl/enc/fsl_enc_cache_store.v
rtl/enc/fsl_enc_cache.v
rtl/enc/fsl_enc_rows.v
rtl/enc/fsl_enc_xform.v
rtl/enc/fsl_enc_front.v
