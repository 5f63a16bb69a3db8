rtl/clm_pkg.sv
rtl/clm_mgmt_pkg.sv
rtl/clm_fifo.sv
rtl/clm_rr_arb.sv
rtl/clm_skid.sv
rtl/clm_ram_1r1w.sv
rtl/clm_ram_1p.sv
rtl/clm_div3.sv
rtl/clm_host_decode.sv
rtl/clm_chan_map.sv
rtl/clm_host_order.sv
rtl/clm_host_req.sv
rtl/clm_host_lists.sv
rtl/clm_host_rd.sv
rtl/clm_host_wr.sv
rtl/clm_host_port.sv
rtl/clm_extent_map.sv
rtl/clm_qos_bucket.sv
rtl/clm_qos_level.sv
rtl/clm_port_arb.sv
rtl/clm_qos.sv
rtl/clm_tracker.sv
rtl/clm_mem_port_wr.sv
rtl/clm_mem_port_ret.sv
rtl/clm_mem_port.sv
rtl/clm_ret_xbar.sv
rtl/clm_pull_net.sv
rtl/clm_maint_walker.sv
rtl/clm_maint.sv
rtl/clm_mgmt_win.sv
rtl/clm_mgmt_log.sv
rtl/clm_mgmt_apb.sv
rtl/clm_mgmt_check.sv
rtl/clm_mgmt_exec.sv
rtl/clm_mgmt.sv
rtl/clm_pmc.sv
