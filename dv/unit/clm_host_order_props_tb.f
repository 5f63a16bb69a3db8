rtl/clm_pkg.sv
rtl/clm_host_order.sv
formal/clm_host_order_props.sv
dv/unit/clm_host_order_props_tb.sv
