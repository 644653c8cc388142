`verilator_config

lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fsl_ram_sp.v" -match "*row_rdata*" // macro build only: the last macro column pads the word and its top read bits are unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fsl_ram_1r1w.v" -match "*row_rdata*" // macro build only: the last register file column pads the word and its top read bits are unused
