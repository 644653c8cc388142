// top: fsl_enc
// top: fsl_enc CYCLE_W=16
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
rtl/job/fsl_ratercv_rows.v
rtl/enc/fsl_enc_back_fill.v
rtl/enc/fsl_enc_back_select.v
rtl/enc/fsl_enc_back_uci.v
rtl/enc/fsl_enc_back_uci_read.v
rtl/enc/fsl_enc_back_stream.v
rtl/enc/fsl_enc_back.v
rtl/enc/fsl_enc.v
