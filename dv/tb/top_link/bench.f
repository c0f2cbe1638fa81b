+define+TRO_RAM_CHK_RESET_N=tb_top_link.dut_rst_n
+incdir+dv/include
-f rtl/top.f
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/checkers/tro_clock_gate_chk.sv
dv/checkers/tro_crc32_data_chk.sv
dv/checkers/tro_crc32_state_chk.sv
dv/checkers/tro_csr_chk.sv
dv/checkers/tro_fifo_chk.sv
dv/checkers/tro_flit_check_chk.sv
dv/checkers/tro_hard_decoder_chk.sv
dv/checkers/tro_pc_encoder_chk.sv
dv/checkers/tro_rr_arbiter_chk.sv
dv/checkers/tro_rx_adapter_chk.sv
dv/checkers/tro_rx_lane_lock_chk.sv
dv/checkers/tro_esc_queue_chk.sv
dv/checkers/tro_flit_store_chk.sv
dv/checkers/tro_link_rx_chk.sv
dv/checkers/tro_link_tx_chk.sv
dv/checkers/tro_multipath_sched_chk.sv
dv/checkers/tro_path_manager_chk.sv
dv/checkers/tro_replay_buffer_chk.sv
dv/checkers/tro_replay_bus_chk.sv
dv/checkers/tro_soft_decoder_chk.sv
dv/checkers/tro_soft_rx_chk.sv
dv/checkers/tro_switch_sched_chk.sv
dv/checkers/tro_top_chk.sv
dv/checkers/tro_ram_sp_chk.sv
dv/checkers/tro_ram_1r1w_chk.sv
dv/bfm/tro_partner_codec_pkg.sv
dv/bfm/tro_phy_lane_bfm.sv
dv/bfm/tro_partner_line.sv
dv/bfm/tro_partner_rx_lanes.sv
dv/bfm/tro_link_partner_bfm.sv
dv/bfm/tro_traffic_source_bfm.sv
dv/bfm/tro_delivery_scoreboard.sv
dv/bfm/tro_apb_master_bfm.sv
dv/bfm/tro_fast_path_mon.sv
dv/bfm/tro_soft_commit_mon.sv
dv/bfm/tro_esc_load_mon.sv
dv/bfm/tro_tx_psn_mon.sv
+incdir+dv/tb/top_link
dv/tb/top_link/tb_top_link.sv
