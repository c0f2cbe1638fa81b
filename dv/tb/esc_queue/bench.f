+define+TRO_RAM_CHK_RESET_N=tb_esc_queue.rst_n
+incdir+dv/include
-f rtl/common.f
rtl/path/tro_hd_escalation.v
rtl/core/tro_esc_queue.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/checkers/tro_esc_queue_chk.sv
dv/checkers/tro_ram_sp_chk.sv
dv/tb/esc_queue/tb_esc_queue.sv
