`verilator_config

lint_off -rule MULTIDRIVEN -file "*dv/tb/tb_enc.sv" -match "*'tb_enc.desc_*" // the reset test drives the descriptor port itself for the first cycle after reset, while driver_hold keeps the clocked driver from writing it
lint_off -rule MULTIDRIVEN -file "*dv/tb/tb_enc_front.sv" -match "*'tb_enc_front.job_*" // reset_after drives the job port itself for the first cycle after reset, while the clocked driver writes it only out of reset
