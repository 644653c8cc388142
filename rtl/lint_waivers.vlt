`verilator_config

lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fsl_ram_sp.v" -match "*row_rdata*" // macro build only: the last macro column pads the word and its top read bits are unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fsl_ram_1r1w.v" -match "*row_rdata*" // macro build only: the last register file column pads the word and its top read bits are unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/dec/fsl_dec.v" -match "*'res_valid'*" // read only by the bound checker fsl_dec_chk, which asserts it equals done
lint_off -rule UNUSEDSIGNAL -file "*rtl/dec/fsl_dec.v" -match "*'res_check_error'*" // read only by the bound checker fsl_dec_chk, which asserts it never rises
lint_off -rule UNUSEDSIGNAL -file "*rtl/dec/fsl_pe.v" -match "*'n_log'*" // read only by the bound checker fsl_pe_chk, which tells the root stage from the others
lint_off -rule UNUSEDSIGNAL -file "*rtl/dec/fsl_pe_path.v" -match "*'rst'*" // read only by the bound checker fsl_pe_path_chk, which disables its assertions in reset; the path holds no control state
lint_off -rule UNUSEDSIGNAL -file "*rtl/dec/fsl_pe_path.v" -match "*'node_load'*" // read only by the bound checker fsl_pe_path_chk, which compares the node registers with the own stage registers on every node load
lint_off -rule UNUSEDSIGNAL -file "*rtl/dec/fsl_dec_seq.v" -match "*'head'[31:29]*" // schedule word bits 31:29 are reserved and always zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/fsl_enc_cache.v" -match "*'cons_*" // the encoder uses the leaf map and N only; the latency figures, status and crc length of fsl_construct serve the decoder
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/fsl_enc_cache.v" -match "*'sch_wr_*" // the encoder does not use the node schedule that fsl_construct writes for the decoder
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/fsl_enc_front.v" -match "*'queue_count'*" // the job queue's room is read from s_ready, its count only by the bound checker
lint_off -rule VARHIDDEN -file "*rtl/dec/fsl_construct.v" -match "*'job_mode'*" // the argument of crc_length is reported against the job_mode port of fsl_enc_front, a different module that instantiates it
lint_off -rule UNUSEDSIGNAL -file "*rtl/job/fsl_sched_launch.v" -match "*'entry_next'*" // the start test and the occasion check read only the load start, occasion and extent of the queue's next head
lint_off -rule UNUSEDSIGNAL -file "*rtl/job/fsl_sched_launch.v" -match "*'job_extent'*" // read only by the bound checker fsl_sched_launch_chk, which asserts that head_extent_reg equals it
