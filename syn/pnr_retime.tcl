# times a routed unit again under the current constraints, on its extracted parasitics
source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# the flow's own report is kept beside the new one
set reports $::env(REPORTS_DIR)
if {![file exists $reports/6_layout_flow.rpt]} {
  file copy $reports/6_layout.rpt $reports/6_layout_flow.rpt
}
file delete $reports/6_layout_paths.rpt
source [file join [file dirname [info script]] pnr_final.tcl]
