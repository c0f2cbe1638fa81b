# Libraries, cells and units for synthesis and timing on ASAP7

SYN_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(SYN_PLATFORM_DIR)/lib/NLDM
SYN_SDC := syn/tro_unit.sdc

# Standard cells at RVT, the slow corner for setup and the fast one for hold
syn_cell_libs = $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib
SYN_WC_LIBS := $(call syn_cell_libs,SS)
SYN_BC_LIBS := $(call syn_cell_libs,FF)

# Memory macros that the RAM wrappers tile. They have one corner only and
# their own time unit, so they are read after the cells.
SYN_MACRO_LIBS := $(addprefix $(SYN_LIB_DIR)/,fakeram7_256x256.lib fakeram7_64x256.lib \
  fakeram7_128x64.lib fakeram7_2048x39.lib fakeram7_256x32.lib fakeregfile_128x64.lib)

# Cells the platform keeps out of designs: the smallest drive strengths, which
# crowd the routing, scan flip-flops and clock-gate cells
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units, each a top of its file lists with optional parameters. The two RAM
# shapes are those of the deskew buffer and the soft hold banks.
SYN_UNITS := \
  tro_ram_sp tro_ram_sp_tile tro_ram_1r1w tro_clock_gate tro_fifo \
  tro_rr_arbiter tro_crc32_data tro_crc32_state tro_crc32_step \
  tro_flit_check ram_sp_hold ram_1r1w_deskew \
  tro_rx_adapter tro_pc_encoder tro_hard_decoder tro_csr \
  tro_link_rx tro_link_tx tro_replay_buffer \
  tro_esc_queue tro_soft_decoder tro_soft_rx tro_flit_store \
  tro_switch_sched tro_multipath_sched tro_path_manager tro_top

syn_common := tro_ram_sp tro_ram_sp_tile tro_ram_1r1w tro_clock_gate tro_fifo \
  tro_rr_arbiter tro_crc32_data tro_crc32_state tro_crc32_step tro_flit_check
$(foreach unit,$(syn_common),$(eval SYN_TOP_$(unit) := $(unit))$(eval SYN_LIST_$(unit) := rtl/common.f))
$(foreach unit,tro_rx_adapter tro_pc_encoder tro_hard_decoder,\
  $(eval SYN_TOP_$(unit) := $(unit))$(eval SYN_LIST_$(unit) := rtl/common.f rtl/path.f))

$(foreach unit,tro_link_rx tro_link_tx tro_replay_buffer,\
  $(eval SYN_TOP_$(unit) := $(unit))$(eval SYN_LIST_$(unit) := rtl/common.f rtl/link.f))
$(foreach unit,tro_esc_queue tro_soft_decoder tro_soft_rx tro_flit_store tro_switch_sched \
  tro_multipath_sched tro_path_manager,\
  $(eval SYN_TOP_$(unit) := $(unit))$(eval SYN_LIST_$(unit) := rtl/common.f rtl/core.f))

# The whole block at full size
SYN_TOP_tro_top := tro_top
SYN_LIST_tro_top := rtl/top.f
SYN_LATCHES_tro_top := *enable_latch*

# The whole block is never laid out, so no repair buffers its wide nets, and
# its timing report counts them as they stand. It is therefore built for 90%
# of the period, which leaves that report room for them. The clock it is
# timed against stays 533 MHz. The units keep the full period, because
# layout repairs their nets.
SYN_AIM_tro_top := 0.9

SYN_TOP_tro_csr := tro_csr
SYN_LIST_tro_csr := rtl/csr.f

SYN_TOP_ram_sp_hold := tro_ram_sp
SYN_LIST_ram_sp_hold := rtl/common.f
SYN_PARAMS_ram_sp_hold := WIDTH=2048 DEPTH=24 ADDR_W=5

SYN_TOP_ram_1r1w_deskew := tro_ram_1r1w
SYN_LIST_ram_1r1w_deskew := rtl/common.f
SYN_PARAMS_ram_1r1w_deskew := WIDTH=512 DEPTH=24 ADDR_W=5

# The clock-gate wrapper holds its enable in a latch while the clock is high,
# which is how the gate avoids glitches, so that latch is intended
SYN_LATCHES_tro_clock_gate := enable_latch*

# The soft flit check and link receive each hold two six-word payload RAMs
# read at a 3-bit word counter, so their RTL reads words 6 and 7 as x. The
# proof takes that x as any value, here and in make pnr, which takes this
# setting where pnr/units.mk gives none. With the x to be matched whatever it
# holds, the soft flit check's proof ended undecided with the 1,024 read data
# bits of its two buffers apart.
EQ_UNDEFINED_READS_tro_soft_rx := 1
EQ_UNDEFINED_READS_tro_link_rx := 1

# Link transmit picks one of its three frame buffers with 2-bit pointers, so
# its RTL reads the occupancy, PSN, fields, payload, word count and CRC of
# buffer 3 as x. The reset clears the pointers and they wrap after buffer 2,
# so that read never happens after the reset. With the x to be matched
# whatever it holds, the proof ended undecided with no relation found between
# the registers.
EQ_UNDEFINED_READS_tro_link_tx := 1

export SYN_SDC SYN_WC_LIBS SYN_BC_LIBS SYN_MACRO_LIBS SYN_DONT_USE
