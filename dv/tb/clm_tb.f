-f rtl/clm_pmc.f
+incdir+dv/tb
dv/tb/clm_tb_host_if.sv
dv/tb/clm_tb_mem_if.sv
dv/tb/clm_tb_apb_if.sv
dv/tb/clm_tb_pkg.sv
dv/tb/clm_tb_top.sv
