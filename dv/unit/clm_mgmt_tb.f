rtl/clm_pkg.sv
rtl/clm_mgmt_pkg.sv
rtl/clm_fifo.sv
rtl/clm_ram_1r1w.sv
rtl/clm_mgmt_apb.sv
rtl/clm_mgmt_win.sv
rtl/clm_mgmt_check.sv
rtl/clm_mgmt_exec.sv
rtl/clm_mgmt_log.sv
rtl/clm_mgmt.sv
dv/unit/clm_mgmt_bench.sv
dv/unit/clm_mgmt_tb.sv
