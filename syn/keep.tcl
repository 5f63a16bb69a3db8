# units and their blocks keep their own hierarchy, so cell counts and path names stay per unit
foreach unit {
  clm_host_port clm_host_decode clm_host_req clm_host_lists clm_host_rd clm_host_wr clm_host_order
  clm_extent_map clm_qos clm_port_arb clm_mem_port clm_tracker clm_mem_port_wr clm_mem_port_ret
  clm_ret_xbar clm_pull_net clm_maint clm_mgmt clm_mgmt_apb clm_mgmt_check clm_mgmt_exec
  clm_mgmt_log clm_mgmt_win
} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
