+define+TRO_RAM_CHK_RESET_N=tb_link_rx.rst_n
+incdir+dv/include
-f rtl/common.f
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeregfile_128x64.v
rtl/path/tro_lrx_window.v
rtl/path/tro_link_rx.v
dv/checkers/tro_link_rx_chk.sv
dv/checkers/tro_ram_sp_chk.sv
dv/checkers/tro_ram_1r1w_chk.sv
dv/bfm/tro_partner_codec_pkg.sv
dv/tb/link_rx/tb_link_rx.sv
