rtl/clm_pkg.sv
rtl/clm_rr_arb.sv
rtl/clm_tracker.sv
dv/unit/clm_tracker_tb.sv
