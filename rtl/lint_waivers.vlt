`verilator_config

lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fsl_ram_sp.v" -match "*row_rdata*" // macro build only: the last macro column pads the word and its top read bits are unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fsl_ram_1r1w.v" -match "*row_rdata*" // macro build only: the last register file column pads the word and its top read bits are unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/dec/fsl_dec.v" -match "*'res_valid'*" // read only by the bound checker fsl_dec_chk, which asserts it equals done
lint_off -rule UNUSEDSIGNAL -file "*rtl/dec/fsl_dec.v" -match "*'res_check_error'*" // read only by the bound checker fsl_dec_chk, which asserts it never rises
lint_off -rule UNUSEDSIGNAL -file "*rtl/dec/fsl_dec_seq.v" -match "*'head'[31:29]*" // schedule word bits 31:29 are reserved and always zero
