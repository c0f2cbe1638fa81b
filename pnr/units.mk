# Units of the layout build and their sizes
#
# Every unit of synthesis under 40,000 cells is laid out whole. A larger
# unit is laid out at the reduced sizes of the interface specification where
# it has parameters for them. The hard decoder, link receive, link transmit
# and the soft decoder have none, so their submodules are laid out as units
# of their own, each at the parameters of its instance. What is left out is
# listed with its reason.

PNR_CONFIG := pnr/config.mk

# Expanded where it is used, because the lists of submodules follow below
PNR_UNITS = \
  tro_ram_sp tro_ram_sp_tile tro_ram_1r1w tro_clock_gate tro_fifo tro_rr_arbiter \
  tro_crc32_data tro_crc32_state tro_crc32_step tro_flit_check \
  ram_sp_hold ram_1r1w_deskew \
  tro_rx_adapter tro_pc_encoder tro_esc_queue tro_csr \
  $(PNR_HARD_DECODER_UNITS) $(PNR_LINK_RX_UNITS) $(PNR_LINK_TX_UNITS) $(PNR_SOFT_DECODER_UNITS) \
  tro_replay_buffer tro_multipath_sched tro_path_manager tro_soft_rx tro_switch_sched tro_flit_store

# Reduced sizes, those of the layout column of the parameter table
PNR_PARAMS_tro_csr := PATHS=2 BUNDLES=1
PNR_PARAMS_tro_switch_sched := PATHS=2 BUNDLES=1 SLOTS=64
PNR_PARAMS_tro_flit_store := PATHS=2 BUNDLES=1 SLOTS=64 WRITERS=3 WINDOW=32

# At the reduced size the switch scheduler keeps its 9-bit slot numbers and
# 2-bit bundle numbers, so its RTL reads the links, tails, slot destinations
# and bundle pulses past their depth as x for slots and bundles that this size
# never carries. The proof takes that x as any value: with the x to be matched
# whatever it holds, it found no relation for 22 registers and ended
# undecided, in this round and the last.
PNR_UNDEFINED_READS_tro_switch_sched := 1

# The soft flit check, link receive and link transmit read arrays past their
# ends at every size, so they take the setting of syn/synth.mk
# (EQ_UNDEFINED_READS_), which make pnr falls back to. In layout too, each
# proof that had to match that x ended undecided: the soft flit check's from
# power-up with no relation found between the registers, in this round and
# the last, link receive's from power-up and from the reset, and link
# transmit's, on the same routed netlist, after 1,200 s each.

# Submodules of the units without size parameters. A unit of this kind
# names its module (PNR_TOP_), file lists (PNR_LIST_) and the parameters of
# its instance where they differ from the module's defaults.
pnr_path_lists := rtl/common.f rtl/path.f
pnr_core_lists := rtl/common.f rtl/core.f

# Hard decoder: row stage, engine, pass buffer and escalation. The pass
# buffer holds 44,919 cells at the decoder's three slots, so it is laid out
# at two (SLOTS is its size parameter). The hard decoder is laid out whole as
# well, like link receive, because its own logic outside these submodules
# cannot be laid out apart from them.
PNR_HARD_DECODER_UNITS := tro_hd_row_stage tro_hd_engine hd_frame_out_2 tro_hd_escalation tro_hard_decoder
PNR_TOP_hd_frame_out_2 := tro_hd_frame_out
PNR_PARAMS_hd_frame_out_2 := SLOTS=2 SLOT_W=2

# Link receive: the flit check is the common cell, and the two payload
# buffers are 1R1W RAMs of six 512-bit words. Link receive is laid out whole
# as well, 651 cells past the 40,000, because its own logic outside these
# submodules cannot be laid out apart from them.
PNR_LINK_RX_UNITS := tro_lrx_window ram_1r1w_link tro_link_rx
PNR_TOP_ram_1r1w_link := tro_ram_1r1w
PNR_LIST_ram_1r1w_link := rtl/common.f
PNR_PARAMS_ram_1r1w_link := WIDTH=512 DEPTH=6 ADDR_W=3

# At six words the RAM's RTL reads words 6 and 7 of its 3-bit address as x,
# which link receive never asks for. The proof takes that x as any value: with
# the x to be matched whatever it holds, it ended undecided.
PNR_UNDEFINED_READS_ram_1r1w_link := 1

# Link transmit: the three frame buffers and the CRC terms of a stored or
# replayed word, of the fixed fields and of the trailer. Like link receive it
# is laid out whole as well (67,795 cells), because its own logic and that of
# its payload and frame parts outside these submodules cannot be laid out
# apart from them.
PNR_LINK_TX_UNITS := tro_ltx_buffer crc32_data_word crc32_data_fixed crc32_state_trailer tro_link_tx
PNR_TOP_crc32_data_word := tro_crc32_data
PNR_LIST_crc32_data_word := rtl/common.f
PNR_PARAMS_crc32_data_word := DATA_W=512
PNR_TOP_crc32_data_fixed := tro_crc32_data
PNR_LIST_crc32_data_fixed := rtl/common.f
PNR_PARAMS_crc32_data_fixed := DATA_W=3168
PNR_TOP_crc32_state_trailer := tro_crc32_state
PNR_LIST_crc32_state_trailer := rtl/common.f
PNR_PARAMS_crc32_state_trailer := DATA_W=32

# In link transmit the fixed-field term sits alone between registers: the
# header, control and link-state registers drive it and its outputs load
# crc_term_reg. Under the unit budget its XOR cone got 40% of the period, so
# its ports take a register's delays instead (in ps). The inputs take the
# slow corner's clock-to-output of the DFFHQN cells (at most 145 ps at an
# 80 ps clock slew and 5.76 fF) and, on the early side, the fast corner's less
# the driving cell's delay (at least 20 ps). The outputs take the register's
# setup (at most 56 ps) and hold (at most 38 ps for slews up to 80 ps).
PNR_PORT_DELAYS_crc32_data_fixed := input_max=150 input_min=20 output_max=60 output_min=-40

# Soft decoder: the cross check and the stages of a SISO unit. The SISO unit
# itself holds 52,896 cells, so its stages are the layout units.
PNR_SOFT_DECODER_UNITS := tro_sd_cross_check tro_sd_soft_in tro_sd_least_reliable tro_sd_candidates \
  tro_sd_choose tro_sd_extrinsic

$(foreach unit,tro_hd_row_stage tro_hd_engine hd_frame_out_2 tro_hd_escalation tro_hard_decoder tro_lrx_window \
  tro_ltx_buffer,\
  $(eval PNR_LIST_$(unit) := $(pnr_path_lists)))
$(foreach unit,$(PNR_SOFT_DECODER_UNITS),$(eval PNR_LIST_$(unit) := $(pnr_core_lists)))
$(foreach unit,$(filter tro_%,$(PNR_HARD_DECODER_UNITS) $(PNR_LINK_RX_UNITS) $(PNR_LINK_TX_UNITS) \
  $(PNR_SOFT_DECODER_UNITS)),$(eval PNR_TOP_$(unit) := $(unit)))
PNR_LIST_tro_lrx_window := rtl/common.f rtl/link.f
PNR_LIST_tro_ltx_buffer := rtl/common.f rtl/link.f

# Units that are not laid out, with the reason
PNR_NOT_LAID_OUT := tro_soft_decoder tro_sd_siso tro_sd_array tro_top
PNR_REASON_tro_soft_decoder := 366,698 cells and no size parameter: laid out by its submodules
PNR_REASON_tro_sd_siso := 52,896 cells and no size parameter: laid out by its stages
PNR_REASON_tro_sd_array := 155,834 cells of flops holding one 64x64 code block, with no submodule and no size parameter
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
# a halo of 8 um. The hard decoder's escalation holds two banks of the soft
# hold RAM's shape and is placed like it, in a core of half the density,
# because at 25% global routing overflowed on some 171,000 tracks.
PNR_MACRO_COLUMNS := MACRO_PLACEMENT_TCL=$(CURDIR)/pnr/macro_columns.tcl "PLACE_PINS_ARGS=-exclude right:*"

# The soft hold RAM repairs hold once more on the global routes, past the
# flow's cap on hold buffers (global_route_hold.tcl), because the 50 ps hold
# of the macro pins asks for buffers on nearly every port bit. So does the
# hard decoder's escalation, whose hold data run from a port to its macros.
# Both aim hold 40 ps past zero: the few registers of the soft hold RAM set
# the port clock's early latency, which came out 20.7 ps earlier on the
# extracted wires than on the global routes, and its port paths ended 14.2 ps
# short with 10 ps.
PNR_HOLD_REPAIR := POST_GLOBAL_ROUTE_TCL=$(CURDIR)/pnr/global_route_hold.tcl

PNR_FLOW_OPTIONS_tro_ram_sp_tile := CORE_UTILIZATION=25
PNR_FLOW_OPTIONS_tro_clock_gate := CORE_UTILIZATION=1
PNR_FLOW_OPTIONS_ram_sp_hold := CORE_UTILIZATION=25 $(PNR_MACRO_COLUMNS) $(PNR_HOLD_REPAIR) HOLD_SLACK_MARGIN=40
PNR_FLOW_OPTIONS_tro_hd_escalation := CORE_UTILIZATION=12 $(PNR_MACRO_COLUMNS) $(PNR_HOLD_REPAIR) HOLD_SLACK_MARGIN=40

# The hard decoder whole holds the escalation's 16 macros, and its hold data
# run from the decoder's ports to them, so it takes the escalation's macro
# columns, second hold repair and hold margin. At 16% its core (about 490 um
# on a side for 38,804 um2 after synthesis) holds the macros in two columns
# of nine and seven, as the escalation's did when it passed. At 25% the
# escalation's three columns overflowed global routing.
PNR_FLOW_OPTIONS_tro_hard_decoder := CORE_UTILIZATION=16 $(PNR_MACRO_COLUMNS) $(PNR_HOLD_REPAIR) HOLD_SLACK_MARGIN=40
PNR_FLOW_OPTIONS_ram_1r1w_deskew := CORE_UTILIZATION=20 "MACRO_PLACE_HALO=8 8" $(PNR_MACRO_COLUMNS)

# The receive adapter aims hold repair 40 ps past zero. Its paths from a
# register to an output meet hold on the estimated wires of repair and lose
# up to 25 ps on the extracted wires of the final report, where the clock
# tree's spread, and so the port clock's span, comes out otherwise. With 10
# ps they ended 2.1 ps short, with 25 ps 0.2 ps short.
PNR_FLOW_OPTIONS_tro_rx_adapter := CORE_UTILIZATION=20 "MACRO_PLACE_HALO=8 2" $(PNR_MACRO_COLUMNS) HOLD_SLACK_MARGIN=40

# Units with more port bits than the default core's edges hold: pins on every
# track of the pin layers, and a core sized for the pins (14,231 port bits of
# the path manager, 18,596 of the escalation queue)
PNR_PINS_EVERY_TRACK := "PLACE_PINS_ARGS=-min_distance 1 -min_distance_in_tracks"
PNR_FLOW_OPTIONS_tro_path_manager := CORE_UTILIZATION=8 $(PNR_PINS_EVERY_TRACK)
PNR_FLOW_OPTIONS_tro_esc_queue := CORE_UTILIZATION=25 $(PNR_PINS_EVERY_TRACK)

# The frame buffer of link transmit has 3,658 port bits on some 1,400 um2 of
# cells, more than the edges of the default core hold two tracks apart
PNR_FLOW_OPTIONS_tro_ltx_buffer := CORE_UTILIZATION=25 $(PNR_PINS_EVERY_TRACK)
