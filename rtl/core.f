+incdir+rtl
rtl/core/tro_esc_queue.v
rtl/core/tro_soft_decoder.v
rtl/core/tro_soft_rx.v
rtl/core/tro_flit_store.v
rtl/core/tro_switch_sched.v
rtl/core/tro_multipath_sched.v
rtl/core/tro_path_manager.v
rtl/core/tro_fs_banks.v
rtl/core/tro_fs_count.v
rtl/core/tro_fs_credit.v
rtl/core/tro_fs_reorder.v
