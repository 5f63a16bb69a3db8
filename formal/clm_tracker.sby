[tasks]
entries4
window
full

[options]
entries4: mode prove
entries4: depth 2
window: mode prove
window: depth 2
full: mode bmc
full: depth 8

[engines]
smtbmc bitwuzla

[script]
entries4: read_slang -D FORMAL -G ENTRIES=4 clm_pkg.sv clm_rr_arb.sv clm_tracker.sv clm_tracker_props.sv --top clm_tracker_props
window: read_slang -D FORMAL -G IN_USE_MAX=4 clm_pkg.sv clm_rr_arb.sv clm_tracker.sv clm_tracker_props.sv --top clm_tracker_props
full: read_slang -D FORMAL clm_pkg.sv clm_rr_arb.sv clm_tracker.sv clm_tracker_props.sv --top clm_tracker_props
prep -top clm_tracker_props
full: chformal -remove c:f_lemma_window c:f_lemma_order

[files]
../rtl/clm_pkg.sv
../rtl/clm_rr_arb.sv
../rtl/clm_tracker.sv
clm_tracker_props.sv
