+incdir+dv/include
-f rtl/common.f
dv/checkers/tro_crc32_data_chk.sv
dv/checkers/tro_crc32_state_chk.sv
dv/checkers/tro_flit_check_chk.sv
dv/tb/common_flit_check/tb_common_flit_check.sv
