+incdir+rtl
rtl/path/tro_link_rx.v
rtl/path/tro_link_tx.v
rtl/path/tro_replay_buffer.v
rtl/path/tro_lrx_window.v
rtl/path/tro_ltx_buffer.v
rtl/path/tro_ltx_frame.v
rtl/path/tro_ltx_payload.v
rtl/path/tro_rb_window.v
