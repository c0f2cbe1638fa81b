`verilator_config

// The decoders' line units are verilated and compiled once, as a block of
// their own. The decoder itself stays in line, because two blocks built side
// by side raced over the precompiled header of the outer one.
hier_block -module "tro_sd_siso"
