rtl/clm_pkg.sv
rtl/clm_chan_map.sv
dv/unit/clm_chan_map_tb.sv
