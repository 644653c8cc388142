// top: fsl_top ENGINES=2 DEC_N_MAX=512 DEC_UPLINK=0
+incdir+rtl
rtl/common/fsl_ram_sp.v
rtl/common/fsl_ram_sp_packed.v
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
rtl/dec/fsl_dec_chbuf.v
rtl/dec/fsl_dec_seq.v
rtl/dec/fsl_dec.v
rtl/enc/fsl_enc_crc.v
rtl/enc/fsl_enc_cache_store.v
rtl/enc/fsl_enc_cache.v
rtl/enc/fsl_enc_rows.v
rtl/enc/fsl_enc_xform.v
rtl/enc/fsl_enc_front.v
rtl/enc/fsl_enc_back_fill.v
rtl/enc/fsl_enc_back_select.v
rtl/enc/fsl_enc_back_uci.v
rtl/enc/fsl_enc_back_uci_read.v
rtl/enc/fsl_enc_back_stream.v
rtl/enc/fsl_enc_back.v
rtl/enc/fsl_enc.v
rtl/job/fsl_regs_ring.v
rtl/job/fsl_regs_credit.v
rtl/job/fsl_regs_irq.v
rtl/job/fsl_regs.v
rtl/job/fsl_dma_slice.v
rtl/job/fsl_dma_fetch.v
rtl/job/fsl_dma_record.v
rtl/job/fsl_dma.v
rtl/job/fsl_llr_buf_store.v
rtl/job/fsl_llr_buf.v
rtl/job/fsl_sched_stamp.v
rtl/job/fsl_sched_later.v
rtl/job/fsl_sched_timer.v
rtl/job/fsl_sched_parse.v
rtl/job/fsl_sched_queue.v
rtl/job/fsl_sched_latency.v
rtl/job/fsl_sched_late.v
rtl/job/fsl_sched_admit.v
rtl/job/fsl_sched_launch.v
rtl/job/fsl_sched_engine.v
rtl/job/fsl_sched_record.v
rtl/job/fsl_sched.v
rtl/job/fsl_ratercv_gold_table.v
rtl/job/fsl_ratercv_gold.v
rtl/job/fsl_ratercv_pack.v
rtl/job/fsl_ratercv_rows.v
rtl/job/fsl_ratercv_triangle.v
rtl/job/fsl_ratercv_bundle.v
rtl/job/fsl_ratercv_read.v
rtl/job/fsl_ratercv_deil.v
rtl/job/fsl_ratercv.v
rtl/fsl_top.v
