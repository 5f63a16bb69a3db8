[tasks]
small
large

[options]
small: mode prove
large: mode bmc
small: depth 14
large: depth 4

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -G NUM_HOSTS=4 -G NUM_PORTS=2 -G WEIGHT_LIMIT=2 -G ROUND_BOUND=63 -G CREDIT_BOUND=10 clm_pkg.sv clm_ret_xbar.sv clm_ret_xbar_props.sv --top clm_ret_xbar_props
large: read_slang -D FORMAL -G NUM_HOSTS=16 -G NUM_PORTS=8 -G WEIGHT_LIMIT=255 clm_pkg.sv clm_ret_xbar.sv clm_ret_xbar_props.sv --top clm_ret_xbar_props
prep -top clm_ret_xbar_props
chformal -remove c:f_round_bound c:f_credit_bound c:f_wait_bound c:f_lemma_wait

[files]
../rtl/clm_pkg.sv
../rtl/clm_ret_xbar.sv
clm_ret_xbar_props.sv
