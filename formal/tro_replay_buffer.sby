# Replay buffer at 4 data entries, PSN window of 64. The payload RAM is a
# black box, because no property reads the payload.
#
# abc pdr did not close these properties in 20 minutes, so they are bounded
# proofs from reset: the bounded task checks every property to depth 11 in
# CI, and the deep task to depth 12 in make formal-deep. The earliest mark
# lands in step 6, so depth 11 reaches the whole mark lag of 3 cycles but
# not the 14-cycle request bound. The wait after the mark is proved without
# a depth in tro_replay_buffer_fair.sby.
[tasks]
bounded
deep
cover

[options]
bounded: mode bmc
bounded: depth 11
deep: mode bmc
deep: depth 12
cover: mode cover
cover: depth 10

[engines]
bounded: abc bmc3
deep: abc bmc3
cover: smtbmc yices

[script]
read_slang tro_ram_sp.v tro_ram_sp_tile.v fakeram7_64x256.v tro_rb_window.v tro_replay_buffer.v tro_replay_buffer_props.sv --top tro_replay_buffer_props --blackboxed-module tro_ram_sp
prep -top tro_replay_buffer_props
# An index past the end of a vector reads X, which the proof lets take any value
techmap -map +/techmap.v t:$shiftx
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/tro_defs.vh
rtl/common/tro_ram_sp.v
rtl/common/tro_ram_sp_tile.v
dv/macros/fakeram7_64x256.v
rtl/path/tro_rb_window.v
rtl/path/tro_replay_buffer.v
formal/tro_replay_buffer_props.sv
