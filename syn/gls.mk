# Gate-level runs: the benches, the units whose netlists replace their RTL in
# each, and the outputs that must be known once reset has ended

GLS_BENCHES := hard_decoder datapath_loop top_link
GLS_UNITS_hard_decoder := tro_rx_adapter tro_hard_decoder
GLS_UNITS_datapath_loop := tro_pc_encoder tro_rx_adapter tro_hard_decoder
GLS_UNITS_top_link := tro_top

# Seeds at gate level, where a bench gives its own list. The whole block
# runs the smoke test alone, which brings the links up and carries traffic
# end to end through the scoreboard.
GLS_SEEDS_top_link := 1

# Netlists come from make synth. GLS_NETLIST_UNIT names another file and
# then no synthesis runs first, for example
# make build/gls/top_link/1.result GLS_NETLIST_tro_top=other/netlist.v
gls_netlist = $(or $(GLS_NETLIST_$(1)),$(BUILD)/synth/$(1)/netlist.v)
gls_synth = $(if $(GLS_NETLIST_$(1)),,$(BUILD)/synth/$(1).result)

# The top bench leaves out the tests that read signals inside the block
GLS_DEFINES := TRO_GATE_LEVEL

# Wall-clock limit of one run in seconds, where a bench needs its own
GLS_TIMEOUT_top_link := 3600

# Control outputs are known on every cycle after reset. A field needs to be
# known only while the valid before the colon is high, because the fields
# come from data registers that reset leaves alone.
GLS_KNOWN_tro_rx_adapter := m_blk_valid m_blk_abort lane_lock lock lock_lost deskew_error
GLS_FIELDS_tro_rx_adapter := m_blk_valid:m_blk_beat,m_blk_data,m_blk_rel

GLS_KNOWN_tro_hard_decoder := m_frame_valid m_verdict_valid m_esc_req m_esc_valid m_esc_abort \
  esc_drop_valid
GLS_FIELDS_tro_hard_decoder := m_frame_valid:m_frame_beat,m_frame_data \
  m_verdict_valid:m_verdict_ok,m_verdict_escalate,m_verdict_corrected,m_verdict_arrival \
  m_esc_req:m_esc_tag m_esc_valid:m_esc_beat,m_esc_data esc_drop_valid:esc_drop_arrival

GLS_KNOWN_tro_pc_encoder := s_frame_ready m_tx_valid
GLS_FIELDS_tro_pc_encoder := m_tx_valid:m_tx_data

GLS_KNOWN_tro_top := m_tx_valid phy_pwr_req s_apb_pready s_apb_pslverr irq
GLS_FIELDS_tro_top := s_apb_pready:s_apb_prdata m_tx_valid:m_tx_data
