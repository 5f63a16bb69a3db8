[tasks]
depth4
depth3
depth1
depth64

[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
depth4: read_slang -D FORMAL -G DEPTH=4 clm_fifo.sv clm_fifo_props.sv --top clm_fifo_props
depth3: read_slang -D FORMAL -G DEPTH=3 clm_fifo.sv clm_fifo_props.sv --top clm_fifo_props
depth1: read_slang -D FORMAL -G DEPTH=1 clm_fifo.sv clm_fifo_props.sv --top clm_fifo_props
depth64: read_slang -D FORMAL -G DEPTH=64 clm_fifo.sv clm_fifo_props.sv --top clm_fifo_props
prep -top clm_fifo_props

[files]
../rtl/clm_fifo.sv
clm_fifo_props.sv
