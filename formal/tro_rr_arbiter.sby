[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang tro_rr_arbiter.v tro_rr_arbiter_props.sv --top tro_rr_arbiter_props
prep -top tro_rr_arbiter_props

[files]
rtl/common/tro_rr_arbiter.v
formal/tro_rr_arbiter_props.sv
