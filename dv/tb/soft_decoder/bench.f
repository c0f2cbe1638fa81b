+incdir+dv/include
-f rtl/common.f
-f rtl/core.f
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/checkers/tro_soft_decoder_chk.sv
dv/tb/soft_decoder/soft_decoder_monitor.sv
dv/tb/soft_decoder/tb_soft_decoder.sv
