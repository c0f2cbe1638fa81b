+incdir+dv/include
-f rtl/common.f
dv/checkers/tro_clock_gate_chk.sv
dv/tb/common_clock_gate/tb_common_clock_gate.sv
