[tasks]
tags8
window
full

[options]
tags8: mode prove
tags8: depth 2
window: mode prove
window: depth 2
full: mode bmc
full: depth 7

[engines]
smtbmc bitwuzla

[script]
tags8: read_slang -D FORMAL -G ENTRIES=8 clm_pkg.sv clm_host_order.sv clm_host_order_props.sv --top clm_host_order_props
window: read_slang -D FORMAL -G TAGS_IN_USE=6 clm_pkg.sv clm_host_order.sv clm_host_order_props.sv --top clm_host_order_props
full: read_slang -D FORMAL clm_pkg.sv clm_host_order.sv clm_host_order_props.sv --top clm_host_order_props
prep -top clm_host_order_props
full: chformal -remove c:f_lemma_chain

[files]
../rtl/clm_pkg.sv
../rtl/clm_host_order.sv
clm_host_order_props.sv
