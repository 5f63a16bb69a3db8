rtl/clm_pkg.sv
rtl/clm_ram_1p.sv
rtl/clm_extent_map.sv
formal/clm_extent_map_props.sv
dv/unit/clm_extent_map_props_tb.sv
