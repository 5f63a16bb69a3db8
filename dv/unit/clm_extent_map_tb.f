rtl/clm_pkg.sv
rtl/clm_ram_1p.sv
rtl/clm_extent_map.sv
dv/unit/clm_extent_map_tb.sv
