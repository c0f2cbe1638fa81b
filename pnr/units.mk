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
# wires between the ports and wide macros crowd the default core.
#
# The RAM macros have all their pins on the left edge, on M4. The RAM units
# place them in columns at the right edge of the core, unturned and with the
# pins clear of the M3 and M5 tracks (macro_columns.tcl), and keep their own
# pins off the right edge behind the macros. The macro placer had turned two
# of the deskew RAM's register files by 180 degrees, which put their pins half
# a track off M4, and routing ended with 799 violations at those edges. The
# users of the 1R1W register file, whose 212 pins sit at 0.144 um pitch, keep
# a halo of 8 um.
#
# Nearly every port path of the RAM units needs hold buffers, more than the
# flow's hold repair adds before it stops, so these units repair hold once
# more after the clock tree (hold_repair.tcl). The receive adapter aims hold
# repair 25 ps past zero, because with 10 ps a path from a register to an
# output ended 0.6 ps short on the extracted wires.
PNR_MACRO_COLUMNS := MACRO_PLACEMENT_TCL=$(CURDIR)/pnr/macro_columns.tcl "PLACE_PINS_ARGS=-exclude right:*"
PNR_HOLD_REPAIR := POST_CTS_TCL=$(CURDIR)/pnr/hold_repair.tcl
PNR_FLOW_OPTIONS_tro_ram_sp_tile := CORE_UTILIZATION=25
PNR_FLOW_OPTIONS_tro_clock_gate := CORE_UTILIZATION=1
PNR_FLOW_OPTIONS_ram_sp_hold := CORE_UTILIZATION=25 $(PNR_MACRO_COLUMNS) $(PNR_HOLD_REPAIR)
PNR_FLOW_OPTIONS_ram_1r1w_deskew := CORE_UTILIZATION=20 "MACRO_PLACE_HALO=8 8" $(PNR_MACRO_COLUMNS) $(PNR_HOLD_REPAIR)
PNR_FLOW_OPTIONS_tro_rx_adapter := CORE_UTILIZATION=20 "MACRO_PLACE_HALO=8 2" $(PNR_MACRO_COLUMNS) $(PNR_HOLD_REPAIR) HOLD_SLACK_MARGIN=25

# Units with more port bits than the default core's edges hold: pins on every
# track of the pin layers, and a core sized for the pins (14,195 port bits of
# the path manager, 18,596 of the escalation queue)
PNR_PINS_EVERY_TRACK := "PLACE_PINS_ARGS=-min_distance 1 -min_distance_in_tracks"
PNR_FLOW_OPTIONS_tro_path_manager := CORE_UTILIZATION=8 $(PNR_PINS_EVERY_TRACK)
PNR_FLOW_OPTIONS_tro_esc_queue := CORE_UTILIZATION=25 $(PNR_PINS_EVERY_TRACK) $(PNR_HOLD_REPAIR)
