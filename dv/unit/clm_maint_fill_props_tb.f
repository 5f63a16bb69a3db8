rtl/clm_pkg.sv
rtl/clm_maint_walker.sv
rtl/clm_maint.sv
formal/clm_maint_props.sv
formal/clm_maint_fill_props.sv
dv/unit/clm_maint_fill_props_tb.sv
