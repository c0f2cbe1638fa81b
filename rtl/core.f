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
rtl/core/tro_fs_read_arbiter.v
rtl/core/tro_first_set.v
rtl/core/tro_fs_credit.v
rtl/core/tro_fs_pulse.v
rtl/core/tro_fs_reorder.v
rtl/core/tro_sd_array.v
rtl/core/tro_sd_soft_in.v
rtl/core/tro_sd_lr_merge.v
rtl/core/tro_sd_least_reliable.v
rtl/core/tro_sd_candidates.v
rtl/core/tro_sd_choose.v
rtl/core/tro_sd_extrinsic.v
rtl/core/tro_sd_siso.v
rtl/core/tro_sd_cross_check.v
rtl/core/tro_pm_link_state.v
rtl/core/tro_pm_health.v
rtl/core/tro_pm_park.v
rtl/core/tro_fs_sweep.v
rtl/core/tro_fs_write_arbiter.v
rtl/core/tro_pm_bundle.v
rtl/core/tro_pm_restart.v
