+incdir+rtl
rtl/core/tro_csr_counter.v
rtl/core/tro_csr_counter_block.v
rtl/core/tro_csr_apb.v
rtl/core/tro_csr_config.v
rtl/core/tro_csr_counters.v
rtl/core/tro_csr_read.v
rtl/core/tro_csr.v
