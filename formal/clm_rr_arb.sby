[tasks]
n4
n16
n64

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
n4: read_slang -D FORMAL -G N=4 clm_rr_arb.sv clm_rr_arb_props.sv --top clm_rr_arb_props
n16: read_slang -D FORMAL -G N=16 clm_rr_arb.sv clm_rr_arb_props.sv --top clm_rr_arb_props
n64: read_slang -D FORMAL -G N=64 clm_rr_arb.sv clm_rr_arb_props.sv --top clm_rr_arb_props
prep -top clm_rr_arb_props

[files]
../rtl/clm_rr_arb.sv
clm_rr_arb_props.sv
