`verilator_config

// ENCODER
hier_block -module "hsr_enc_core"

// DECODER
hier_block -module "hsr_dec_wordq"
hier_block -module "hsr_dec_funnel"
hier_block -module "hsr_dec_parse"
hier_block -module "hsr_dec_back"
