# Tool bindings of the flow, included by the top Makefile

# Bench runs in the team simulator
SIM_RUN := $(CURDIR)/tools/sim_run

# Structural elaboration check in synthesis
ELAB_CHECK := $(CURDIR)/tools/elab_check

# Synthesis and timing of one unit
SYNTH_UNIT := $(CURDIR)/tools/synth_unit

export SIM_RUN

# Commands the flow needs on PATH
FLOW_TOOLS := poppy gatesyn laypnr

# Equivalence of one synthesized unit, and bench runs on netlists
EQ_UNIT := $(CURDIR)/tools/eq_unit
GLS_RUN := $(CURDIR)/tools/gls_run
FLOW_TOOLS += eqcheck
