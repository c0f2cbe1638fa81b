+incdir+rtl
rtl/common/tro_ram_sp_tile.v
rtl/common/tro_ram_sp.v
rtl/common/tro_ram_1r1w.v
rtl/common/tro_clock_gate.v
rtl/common/tro_fifo.v
rtl/common/tro_rr_arbiter.v
rtl/common/tro_crc32_data.v
rtl/common/tro_crc32_state.v
rtl/common/tro_crc32_step.v
rtl/common/tro_flit_check.v
