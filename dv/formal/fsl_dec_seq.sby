[tasks]
prove
prove_all_n
cover

[options]
prove: mode prove
prove: depth 8
prove_all_n: mode prove
prove_all_n: depth 8
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
prove: read_slang -I. --top fsl_dec_seq_formal -G N_LOG_MIN=3 -G N_LOG_MAX=5 fsl_dec_seq.v fsl_schedule_legal.sv fsl_dec_seq_formal.sv
prove_all_n: read_slang -I. --top fsl_dec_seq_formal -G N_LOG_MIN=3 -G N_LOG_MAX=10 fsl_dec_seq.v fsl_schedule_legal.sv fsl_dec_seq_formal.sv
cover: read_slang -I. --top fsl_dec_seq_formal -G N_LOG_MIN=3 -G N_LOG_MAX=3 fsl_dec_seq.v fsl_schedule_legal.sv fsl_dec_seq_formal.sv
prep -top fsl_dec_seq_formal

[files]
rtl/fsl_defs.vh
rtl/dec/fsl_dec_seq.v
dv/formal/fsl_cost.svh
dv/formal/fsl_schedule_legal.sv
dv/formal/fsl_dec_seq_formal.sv
