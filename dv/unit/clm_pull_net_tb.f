rtl/clm_pkg.sv
rtl/clm_rr_arb.sv
rtl/clm_pull_net.sv
dv/unit/clm_pull_net_tb.sv
