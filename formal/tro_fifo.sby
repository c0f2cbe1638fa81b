[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang tro_fifo.v tro_fifo_props.sv --top tro_fifo_props
prep -top tro_fifo_props

[files]
rtl/common/tro_fifo.v
formal/tro_fifo_props.sv
