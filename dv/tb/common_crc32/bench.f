+incdir+dv/include
-f rtl/common.f
dv/checkers/tro_crc32_data_chk.sv
dv/checkers/tro_crc32_state_chk.sv
dv/tb/common_crc32/tb_common_crc32.sv
