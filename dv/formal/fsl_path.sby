[tasks]
l2 list2 prove
l4 list4 prove
cover_l2 list2 cover
cover_l4 list4 cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
list2: read_slang -I. --top fsl_path_formal -G LIST_SIZE=2 fsl_path_sel.v fsl_path.v fsl_path_formal.sv
list4: read_slang -I. --top fsl_path_formal -G LIST_SIZE=4 fsl_path_sel.v fsl_path.v fsl_path_formal.sv
prep -top fsl_path_formal

[files]
rtl/fsl_defs.vh
rtl/dec/fsl_path_sel.v
rtl/dec/fsl_path.v
dv/formal/fsl_path_formal.sv
