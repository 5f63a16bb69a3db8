rtl/clm_rr_arb.sv
formal/clm_rr_arb_props.sv
dv/unit/clm_rr_arb_props_tb.sv
