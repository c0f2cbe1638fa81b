# Flit store at the formal size: PATHS 2, BUNDLES 1, SLOTS 16, WRITERS 3, WINDOW 4.
# The payload banks are black boxes, because no property reads the payload.
#
# Only a_grant_slot_range closes in abc pdr. The other properties did not close
# in 15 minutes of abc pdr, so the prove task drops them. They are bounded
# proofs only, from reset: the bounded task checks every property to depth 14,
# and the deep task checks the watched outcome and the release bound to depth 24.
# The deep task takes about 19 minutes, so it runs in make formal-deep and
# not in CI.
[tasks]
prove
bounded
deep
cover

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 14
deep: mode bmc
deep: depth 24
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bounded: abc bmc3
deep: abc bmc3
cover: smtbmc yices

[script]
read_slang tro_rr_arbiter.v tro_ram_sp.v tro_fs_banks.v tro_fs_count.v tro_first_set.v tro_fs_credit.v tro_fs_reorder.v tro_fs_sweep.v tro_flit_store.v tro_flit_store_props.sv --top tro_flit_store_props --blackboxed-module tro_ram_sp
prep -top tro_flit_store_props
# An index past the end of a vector reads X, which the proof lets take any value
techmap -map +/techmap.v t:$shiftx
setundef -undriven -anyseq
setundef -anyseq
prove: chformal -assert -remove tro_flit_store_props/a_grant_slot_free tro_flit_store_props/a_release_stored tro_flit_store_props/a_watch_outcome tro_flit_store_props/a_watch_order tro_flit_store_props/a_watch_unique tro_flit_store_props/a_watch_kept tro_flit_store_props/a_watch_progress
deep: chformal -assert -remove tro_flit_store_props/a_grant_slot_range tro_flit_store_props/a_grant_slot_free tro_flit_store_props/a_release_stored tro_flit_store_props/a_watch_order tro_flit_store_props/a_watch_unique tro_flit_store_props/a_watch_kept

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
rtl/core/tro_flit_store.v
formal/tro_flit_store_props.sv
