rtl/clm_pkg.sv
rtl/clm_div3.sv
rtl/clm_host_decode.sv
dv/unit/clm_host_decode_tb.sv
