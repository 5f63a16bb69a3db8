rtl/clm_pkg.sv
rtl/clm_maint_walker.sv
rtl/clm_maint.sv
dv/unit/clm_maint_tb.sv
