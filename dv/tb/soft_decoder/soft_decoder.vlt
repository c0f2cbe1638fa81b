`verilator_config

// Every instance gets code of its own, so the decoder and its line units are
// verilated and compiled once each, as blocks of their own
hier_block -module "tro_soft_decoder"
hier_block -module "tro_sd_siso"
