rtl/clm_pkg.sv
rtl/clm_fifo.sv
rtl/clm_rr_arb.sv
rtl/clm_ram_1r1w.sv
rtl/clm_tracker.sv
rtl/clm_mem_port_wr.sv
rtl/clm_mem_port_ret.sv
rtl/clm_mem_port.sv
dv/unit/clm_mem_port_tb.sv
