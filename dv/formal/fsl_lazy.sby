[tasks]
l2 list2 prove
l4 list4 prove
cover_l2 list2 cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
list2: read_slang -I. --top fsl_lazy_formal -G LIST_SIZE=2 -G DEC_N_MAX=32 fsl_ram_sp.v fsl_dec_seq.v fsl_pe_path.v fsl_pe_node.v fsl_pe_cross.v fsl_pe.v fsl_psum.v fsl_schedule_legal.sv fsl_dec_seq_formal.sv fsl_lazy_formal.sv
list4: read_slang -I. --top fsl_lazy_formal -G LIST_SIZE=4 -G DEC_N_MAX=32 fsl_ram_sp.v fsl_dec_seq.v fsl_pe_path.v fsl_pe_node.v fsl_pe_cross.v fsl_pe.v fsl_psum.v fsl_schedule_legal.sv fsl_dec_seq_formal.sv fsl_lazy_formal.sv
prep -top fsl_lazy_formal

[files]
rtl/fsl_defs.vh
rtl/common/fsl_ram_sp.v
rtl/dec/fsl_dec_seq.v
rtl/dec/fsl_pe_path.v
rtl/dec/fsl_pe_node.v
rtl/dec/fsl_pe_cross.v
rtl/dec/fsl_pe.v
rtl/dec/fsl_psum.v
dv/formal/fsl_cost.svh
dv/formal/fsl_schedule_legal.sv
dv/formal/fsl_dec_seq_formal.sv
dv/formal/fsl_lazy_formal.sv
