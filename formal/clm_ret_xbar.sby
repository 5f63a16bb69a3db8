[tasks]
small
large

[options]
mode prove
small: depth 14
large: depth 3

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -G NUM_HOSTS=4 -G NUM_PORTS=2 -G WAIT_BOUND=6 clm_pkg.sv clm_ret_xbar.sv clm_ret_xbar_props.sv --top clm_ret_xbar_props
large: read_slang -D FORMAL -G NUM_HOSTS=16 -G NUM_PORTS=8 clm_pkg.sv clm_ret_xbar.sv clm_ret_xbar_props.sv --top clm_ret_xbar_props
prep -top clm_ret_xbar_props
large: chformal -remove c:f_wait_bound

[files]
../rtl/clm_pkg.sv
../rtl/clm_ret_xbar.sv
clm_ret_xbar_props.sv
