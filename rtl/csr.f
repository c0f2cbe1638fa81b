+incdir+rtl
rtl/core/tro_csr_counter.v
rtl/core/tro_csr.v
