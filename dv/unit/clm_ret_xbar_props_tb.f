rtl/clm_pkg.sv
rtl/clm_ret_xbar.sv
formal/clm_ret_xbar_props.sv
dv/unit/clm_ret_xbar_props_tb.sv
