+incdir+dv/include
-f rtl/csr.f
dv/checkers/tro_csr_chk.sv
dv/bfm/tro_apb_master_bfm.sv
dv/tb/csr/csr_ref_pkg.sv
dv/tb/csr/tb_csr.sv
