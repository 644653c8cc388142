`verilator_config

// each mapped part is verilated on its own
hier_block -module "fsl_sched"
hier_block -module "fsl_enc"
hier_block -module "fsl_dec"
hier_block -module "fsl_ratercv"
hier_block -module "fsl_construct"
