# Replay offers of the replay buffer at 4 data entries. The prove task shows
# without a depth, by PDR with the harness's two potentials as invariants,
# that a marked entry is offered after at most 3 offers of other entries and
# within 10 cycles while every request is granted within 2 cycles. The cover
# task reaches an offer at each bound exactly, in steps 12 and 15 from reset.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang tro_ram_sp.v tro_ram_sp_tile.v fakeram7_64x256.v tro_rb_window.v tro_replay_buffer.v tro_replay_buffer_fair_props.sv --top tro_replay_buffer_fair_props --blackboxed-module tro_ram_sp
prep -top tro_replay_buffer_fair_props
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
formal/tro_replay_buffer_fair_props.sv
