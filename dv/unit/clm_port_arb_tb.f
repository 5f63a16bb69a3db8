rtl/clm_pkg.sv
rtl/clm_qos_bucket.sv
rtl/clm_qos_level.sv
rtl/clm_rr_arb.sv
rtl/clm_port_arb.sv
rtl/clm_qos.sv
dv/unit/clm_port_arb_tb.sv
