rtl/clm_pkg.sv
rtl/clm_rr_arb.sv
rtl/clm_port_arb.sv
formal/clm_port_arb_props.sv
dv/unit/clm_port_arb_props_tb.sv
