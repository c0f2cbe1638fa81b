+incdir+dv/include
-f rtl/common.f
dv/checkers/tro_fifo_chk.sv
formal/tro_fifo_sva.sv
dv/tb/common_fifo/common_fifo_agent.sv
dv/tb/common_fifo/tb_common_fifo.sv
