# Router bindings of the layout flow, included by the top Makefile

# Layout and routed-netlist proof of one unit
PNR_UNIT := $(CURDIR)/tools/pnr_unit

# The router runs the stock flow's steps. Port delays are given against a
# virtual clock, which a hook after the floorplan has follow the clock
# tree's arrival at the registers, so that ports are timed against a
# neighbour with a tree like this one.
PNR_ROUTER := laypnr
PNR_ROUTER_OPTIONS := POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align.tcl

export PNR_ROUTER PNR_ROUTER_OPTIONS
