+incdir+dv/include
+incdir+rtl
dv/bfm/tro_partner_codec_pkg.sv
dv/bfm/tro_phy_lane_bfm.sv
dv/bfm/tro_partner_line.sv
dv/bfm/tro_partner_rx_lanes.sv
dv/bfm/tro_link_partner_bfm.sv
dv/bfm/tro_traffic_source_bfm.sv
dv/bfm/tro_delivery_scoreboard.sv
dv/tb/partner_loop/tb_partner_loop.sv
