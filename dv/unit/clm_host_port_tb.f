rtl/clm_pkg.sv
rtl/clm_fifo.sv
rtl/clm_rr_arb.sv
rtl/clm_ram_1r1w.sv
rtl/clm_div3.sv
rtl/clm_host_decode.sv
rtl/clm_chan_map.sv
rtl/clm_host_order.sv
rtl/clm_skid.sv
rtl/clm_host_req.sv
rtl/clm_host_lists.sv
rtl/clm_host_rd.sv
rtl/clm_host_wr.sv
rtl/clm_host_port.sv
dv/unit/clm_host_port_tb.sv
