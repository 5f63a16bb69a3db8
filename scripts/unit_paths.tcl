# input cone stops at flops and memories
set stop {$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr,$ff,$memwr,$memwr_v2,$mem,$mem_v2}

proc no_path {top params outputs count {sources w:i_*}} {
  yosys design -reset
  yosys read_slang -f rtl/clm_pmc.f --top $top {*}$params
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten
  yosys opt_clean

  yosys select -set outputs {*}$outputs
  yosys select -assert-count $count @outputs
  yosys select -set sources {*}$sources
  yosys select -assert-min 1 @sources
  yosys select -set cone @outputs %ci*:-$::stop
  yosys select -assert-none @cone @sources %i
}

switch [lindex $argv 0] {
  ready {
    # address and write channel payload
    no_path clm_host_port {} {w:o_arready w:o_awready} 2 \
      {w:i_ar* w:i_aw* %u w:i_arvalid %d w:i_awvalid %d w:i_wvalid w:i_wdata w:i_wstrb w:i_wlast %u %u %u %u}
    yosys select -assert-count 16 @sources
  }
  units {
    no_path clm_pull_net {-G NUM_HOSTS=4 -G NUM_PORTS=2} {w:o_pull_ready w:o_host_pull_valid w:o_host_pull_slot} 3
    no_path clm_mem_port {-G NUM_HOSTS=4 -G DEV_AW=38} w:o_pull_* 6
    no_path clm_extent_map {-G NUM_HOSTS=4 -G FMAP_ENTRIES=512 -G OWN_ENTRIES=2048} w:o_lk_ready 1
    no_path clm_host_port {-G NUM_PORTS=2 -G DEV_AW=38 -G FMAP_ENTRIES=512} w:o_lk_valid 1
    no_path clm_mgmt {-G NUM_HOSTS=4 -G NUM_PORTS=2 -G DEV_AW=38 -G FMAP_ENTRIES=512 -G OWN_ENTRIES=2048} w:o_done_ready 1
    no_path clm_maint {-G NUM_HOSTS=4 -G NUM_PORTS=2 -G DEV_AW=38} w:o_op_ready 1

    # busy bits enter flops directly
    yosys opt_dff
    yosys opt_clean
    yosys select -assert-min 1 w:i_host_pend_busy %co1 c:* %i
    yosys select -assert-none w:i_host_pend_busy %co1 c:* %i {t:$sdff} %d

    no_path clm_ret_xbar {-G NUM_HOSTS=4 -G NUM_PORTS=2} {w:o_gnt_valid w:o_gnt_host w:o_gnt_onehot} 3
  }
  default {
    error "usage: yosys -c scripts/unit_paths.tcl -- ready|units"
  }
}
