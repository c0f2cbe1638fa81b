+incdir+dv/include
-f rtl/common.f
dv/checkers/tro_rr_arbiter_chk.sv
dv/tb/common_rr_arbiter/common_rr_arbiter_agent.sv
dv/tb/common_rr_arbiter/tb_common_rr_arbiter.sv
