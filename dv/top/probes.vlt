`verilator_config
// T4 stage of the tag pipeline, read by the maintenance race test
public_flat_rd -module "bll_tagpipe" -var "t4_valid_reg"
public_flat_rd -module "bll_tagpipe" -var "t4_src"
// Read requests and data-unit rows of the ingress, read by the R stall test
public_flat_rd -module "bll_ingress" -var "ig_req_valid"
public_flat_rd -module "bll_ingress" -var "ig_req_ready"
public_flat_rd -module "bll_ingress" -var "ig_req_write"
public_flat_rd -module "bll_ingress" -var "ig_req_line"
public_flat_rd -module "bll_ingress" -var "ig_req_partid"
public_flat_rd -module "bll_ingress" -var "ig_req_handle"
public_flat_rd -module "bll_ingress" -var "dt_rd_valid"
public_flat_rd -module "bll_ingress" -var "dt_rd_handle"
public_flat_rd -module "bll_ingress" -var "dt_rd_beat"
