# Units of the layout build and their sizes
#
# Every unit of synthesis under 40,000 cells is laid out whole. A larger
# unit is laid out at the reduced sizes of the interface specification where
# it has parameters for them, and is otherwise listed with its reason.

PNR_CONFIG := pnr/config.mk

PNR_UNITS := \
  tro_ram_sp tro_ram_sp_tile tro_ram_1r1w tro_clock_gate tro_fifo tro_rr_arbiter \
  tro_crc32_data tro_crc32_state tro_crc32_step tro_flit_check \
  ram_sp_hold ram_1r1w_deskew \
  tro_rx_adapter tro_pc_encoder tro_replay_buffer \
  tro_multipath_sched tro_path_manager tro_esc_queue tro_soft_rx \
  tro_csr tro_switch_sched tro_flit_store

# Reduced sizes, those of the layout column of the parameter table
PNR_PARAMS_tro_csr := PATHS=2 BUNDLES=1
PNR_PARAMS_tro_switch_sched := PATHS=2 BUNDLES=1 SLOTS=64
PNR_PARAMS_tro_flit_store := PATHS=2 BUNDLES=1 SLOTS=64 WRITERS=3 WINDOW=32

# Units that are not laid out, with the reason
PNR_NOT_LAID_OUT := tro_hard_decoder tro_link_rx tro_link_tx tro_soft_decoder tro_top
PNR_REASON_tro_hard_decoder := 102,818 cells at full size and no size parameter
PNR_REASON_tro_link_rx := 40,510 cells at full size and no size parameter
PNR_REASON_tro_link_tx := 62,095 cells at full size and no size parameter
PNR_REASON_tro_soft_decoder := 366,698 cells at full size and no size parameter
PNR_REASON_tro_top := at the reduced sizes it still holds two hard decoders and a soft decoder, so it is laid out unit by unit

# A lower utilization where a macro would not fit the square core of the
# default, which sizes the core by cell and macro area alone, or where the
# wires between the ports and wide macros crowd the default core. The 1R1W
# register file has its 212 pins on one edge at 0.144 um pitch on M4. With a
# halo of 2 um at 30% the deskew RAM ended routing with 1,823 violations,
# nearly all on M4 at those edges. A halo of 8 um at 20% left 799, all at the
# pin edges of the two macros that the macro placer turned by 180 degrees,
# so the wider halo stays but does not close it.
PNR_FLOW_OPTIONS_tro_ram_sp_tile := CORE_UTILIZATION=25
PNR_FLOW_OPTIONS_tro_clock_gate := CORE_UTILIZATION=1
PNR_FLOW_OPTIONS_ram_sp_hold := CORE_UTILIZATION=25
PNR_FLOW_OPTIONS_ram_1r1w_deskew := CORE_UTILIZATION=20 "MACRO_PLACE_HALO=8 8"
PNR_FLOW_OPTIONS_tro_rx_adapter := CORE_UTILIZATION=25 "MACRO_PLACE_HALO=8 8"

# Units with more port bits than the default core's edges hold: pins on every
# track of the pin layers, and a core sized for the pins (14,195 port bits of
# the path manager, 18,596 of the escalation queue)
PNR_PINS_EVERY_TRACK := "PLACE_PINS_ARGS=-min_distance 1 -min_distance_in_tracks"
PNR_FLOW_OPTIONS_tro_path_manager := CORE_UTILIZATION=8 $(PNR_PINS_EVERY_TRACK)
PNR_FLOW_OPTIONS_tro_esc_queue := CORE_UTILIZATION=25 $(PNR_PINS_EVERY_TRACK)
