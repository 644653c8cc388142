// top: fsl_construct DEC_N_MAX=512
// top: fsl_construct DEC_N_MAX=1024
+incdir+rtl
rtl/dec/fsl_rel_rom.v
rtl/dec/fsl_il_rom.v
rtl/dec/fsl_construct_prefrozen.v
rtl/dec/fsl_construct_walk.v
rtl/dec/fsl_construct_pi.v
rtl/dec/fsl_construct_leaf.v
rtl/dec/fsl_construct_class.v
rtl/dec/fsl_construct_dfs.v
rtl/dec/fsl_construct.v
