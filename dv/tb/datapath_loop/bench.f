+define+TRO_RAM_CHK_RESET_N=tb_datapath_loop.rst_n
+incdir+dv/include
-f rtl/common.f
-f rtl/path.f
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/checkers/tro_hard_decoder_chk.sv
dv/checkers/tro_pc_encoder_chk.sv
dv/checkers/tro_rx_adapter_chk.sv
dv/checkers/tro_rx_lane_lock_chk.sv
dv/checkers/tro_ram_sp_chk.sv
dv/checkers/tro_ram_1r1w_chk.sv
dv/bfm/tro_frame_source_bfm.sv
dv/bfm/tro_phy_lane_bfm.sv
dv/bfm/tro_esc_responder_bfm.sv
dv/bfm/tro_hard_decoder_mon.sv
dv/tb/datapath_loop/tb_datapath_loop.sv
