`verilator_config
// T4 stage of the tag pipeline, read by the maintenance race test
public_flat_rd -module "bll_tagpipe" -var "t4_valid_reg"
public_flat_rd -module "bll_tagpipe" -var "t4_src"
