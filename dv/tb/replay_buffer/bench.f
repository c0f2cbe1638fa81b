+define+TRO_RAM_CHK_RESET_N=(tb_replay_buffer.u_full.rst_n&&tb_replay_buffer.u_small.rst_n)
+incdir+dv/include
-f rtl/common.f
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x32.v
rtl/path/tro_rb_window.v
rtl/path/tro_replay_buffer.v
dv/checkers/tro_replay_buffer_chk.sv
dv/checkers/tro_ram_sp_chk.sv
dv/checkers/tro_ram_1r1w_chk.sv
dv/tb/replay_buffer/replay_buffer_agent.sv
dv/tb/replay_buffer/tb_replay_buffer.sv
