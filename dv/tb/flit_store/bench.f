+define+TRO_RAM_CHK_RESET_N=tb_flit_store.rst_n
+incdir+dv/include
-f rtl/common.f
rtl/core/tro_fs_banks.v
rtl/core/tro_fs_count.v
rtl/core/tro_fs_read_arbiter.v
rtl/core/tro_first_set.v
rtl/core/tro_fs_credit.v
rtl/core/tro_fs_pulse.v
rtl/core/tro_fs_reorder.v
rtl/core/tro_fs_sweep.v
rtl/core/tro_fs_write_arbiter.v
rtl/core/tro_flit_store.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeregfile_128x64.v
dv/checkers/tro_flit_store_chk.sv
dv/checkers/tro_ram_sp_chk.sv
dv/checkers/tro_ram_1r1w_chk.sv
dv/tb/flit_store/flit_store_pkg.sv
dv/tb/flit_store/flit_store_writer.sv
dv/tb/flit_store/flit_store_reader.sv
dv/tb/flit_store/tb_flit_store.sv
