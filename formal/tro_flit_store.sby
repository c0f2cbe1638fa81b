# Flit store at the formal size: PATHS 2, BUNDLES 1, SLOTS 16, WRITERS 3, WINDOW 4,
# with the initialization and timeout inputs free. The payload banks are black
# boxes, because no property reads the payload.
#
# Only a_grant_slot_range closes in abc pdr. The other properties did not close
# in 15 minutes of abc pdr, tried while the initialization and timeout inputs
# were still tied low, so the prove task drops them. They are bounded
# proofs only, from reset: the bounded task checks every property to depth 14
# (about 11 minutes on a loaded machine, 3.6 minutes of processor time), and the
# deep task checks them to depth 15, which takes too long for CI, so it runs
# in make formal-deep.
#
# The write task proves the write grant deadline on the write arbiter alone at
# full size, nine writers, to depth 14, the first depth at which a round robin
# fails it. PDR did not close it in 20 minutes, and the last frame of this
# depth alone takes about seven minutes on a loaded machine, so no deeper run
# was made.
[tasks]
prove store
bounded store
deep store
cover store
write arbiter
write_cover arbiter

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 14
deep: mode bmc
deep: depth 15
cover: mode cover
cover: depth 20
write: mode bmc
write: depth 14
write_cover: mode cover
write_cover: depth 14

[engines]
prove: abc pdr
bounded: abc bmc3
deep: abc bmc3
cover: smtbmc yices
write: abc bmc3
write_cover: smtbmc yices

[script]
store: read_slang tro_fs_write_arbiter.v tro_fs_read_arbiter.v tro_fs_pulse.v tro_rr_arbiter.v tro_ram_sp.v tro_fs_banks.v tro_fs_count.v tro_first_set.v tro_fs_credit.v tro_fs_reorder.v tro_fs_sweep.v tro_flit_store.v tro_flit_store_props.sv --top tro_flit_store_props --blackboxed-module tro_ram_sp
store: prep -top tro_flit_store_props
arbiter: read_slang tro_fs_write_arbiter.v tro_fs_write_arbiter_props.sv --top tro_fs_write_arbiter_props
arbiter: prep -top tro_fs_write_arbiter_props
# An index past the end of a vector reads X, which the proof lets take any value
techmap -map +/techmap.v t:$shiftx
setundef -undriven -anyseq
setundef -anyseq
prove: chformal -assert -remove tro_flit_store_props/a_grant_slot_free tro_flit_store_props/a_release_stored tro_flit_store_props/a_watch_outcome tro_flit_store_props/a_watch_order tro_flit_store_props/a_watch_unique tro_flit_store_props/a_watch_kept tro_flit_store_props/a_watch_progress tro_flit_store_props/a_write_deadline tro_flit_store_props/a_release_held
deep: chformal -assert -remove tro_flit_store_props/a_grant_slot_range

[files]
rtl/tro_defs.vh
rtl/common/tro_rr_arbiter.v
rtl/common/tro_ram_sp.v
rtl/core/tro_fs_banks.v
rtl/core/tro_fs_count.v
rtl/core/tro_first_set.v
rtl/core/tro_fs_credit.v
rtl/core/tro_fs_reorder.v
rtl/core/tro_fs_sweep.v
rtl/core/tro_fs_write_arbiter.v
rtl/core/tro_fs_read_arbiter.v
rtl/core/tro_fs_pulse.v
rtl/core/tro_flit_store.v
formal/tro_flit_store_props.sv
formal/tro_fs_write_arbiter_props.sv
