rtl/clm_fifo.sv
formal/clm_fifo_props.sv
dv/unit/clm_fifo_props_tb.sv
