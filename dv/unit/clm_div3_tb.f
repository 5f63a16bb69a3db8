rtl/clm_div3.sv
dv/unit/clm_div3_tb.sv
