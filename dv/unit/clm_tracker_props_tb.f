rtl/clm_pkg.sv
rtl/clm_rr_arb.sv
rtl/clm_tracker.sv
formal/clm_tracker_props.sv
dv/unit/clm_tracker_props_tb.sv
