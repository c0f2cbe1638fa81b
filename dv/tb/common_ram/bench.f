+define+TRO_RAM_CHK_RESET_N=1'b0
+incdir+dv/include
+incdir+dv/tb/common_ram
-f rtl/common.f
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeregfile_128x64.v
dv/checkers/tro_ram_sp_chk.sv
dv/checkers/tro_ram_1r1w_chk.sv
dv/tb/common_ram/common_ram_sp_agent.sv
dv/tb/common_ram/common_ram_1r1w_agent.sv
dv/tb/common_ram/tb_common_ram.sv
