rtl/clm_pkg.sv
rtl/clm_host_order.sv
dv/unit/clm_host_order_tb.sv
