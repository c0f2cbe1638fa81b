+incdir+rtl
rtl/path/tro_rx_lane_lock.v
rtl/path/tro_rx_adapter.v
rtl/path/tro_pc_encoder.v
rtl/path/tro_hd_word_check.v
rtl/path/tro_hd_locate.v
rtl/path/tro_hd_row_stage.v
rtl/path/tro_hd_engine.v
rtl/path/tro_hd_frame_out.v
rtl/path/tro_hd_escalation.v
rtl/path/tro_hard_decoder.v
