[tasks]
small
large

[options]
small: mode prove
small: depth 2
large: mode bmc
large: depth 6

[engines]
small: smtbmc bitwuzla
# the bounded task runs in ABC, whose bmc3 needs about 30% less CPU than smtbmc with bitwuzla here
large: abc dc2; bmc3

[script]
small: read_slang -D FORMAL -G NUM_HOSTS=4 clm_pkg.sv clm_rr_arb.sv clm_port_arb.sv clm_port_arb_props.sv --top clm_port_arb_props
large: read_slang -D FORMAL -G NUM_HOSTS=16 clm_pkg.sv clm_rr_arb.sv clm_port_arb.sv clm_port_arb_props.sv --top clm_port_arb_props
prep -top clm_port_arb_props

[files]
../rtl/clm_pkg.sv
../rtl/clm_rr_arb.sv
../rtl/clm_port_arb.sv
clm_port_arb_props.sv
