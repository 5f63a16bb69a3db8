# Handshake outputs that their receiving unit uses before a register, and the pull requests of
# the memory port, must come from registers: no path from any input of the unit reaches them.
# The host busy bits must enter the maintenance engine straight into registers.

read_slang -f rtl/clm_pmc.f --top clm_pull_net -G NUM_HOSTS=4 -G NUM_PORTS=2
hierarchy -check -top clm_pull_net
proc
flatten
opt_clean
select -set outputs w:o_pull_ready w:o_host_pull_valid w:o_host_pull_slot
select -assert-count 3 @outputs
select -set cone @outputs %ci*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr,$ff,$memwr,$memwr_v2,$mem,$mem_v2
select -assert-none @cone w:i_* %i
design -reset

read_slang -f rtl/clm_pmc.f --top clm_mem_port -G NUM_HOSTS=4 -G DEV_AW=38
hierarchy -check -top clm_mem_port
proc
flatten
opt_clean
select -set outputs w:o_pull_*
select -assert-count 6 @outputs
select -set cone @outputs %ci*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr,$ff,$memwr,$memwr_v2,$mem,$mem_v2
select -assert-none @cone w:i_* %i
design -reset

read_slang -f rtl/clm_pmc.f --top clm_extent_map -G NUM_HOSTS=4 -G FMAP_ENTRIES=512 -G OWN_ENTRIES=2048
hierarchy -check -top clm_extent_map
proc
flatten
opt_clean
select -set outputs w:o_lk_ready
select -assert-count 1 @outputs
select -set cone @outputs %ci*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr,$ff,$memwr,$memwr_v2,$mem,$mem_v2
select -assert-none @cone w:i_* %i
design -reset

read_slang -f rtl/clm_pmc.f --top clm_host_port -G NUM_PORTS=2 -G DEV_AW=38 -G FMAP_ENTRIES=512
hierarchy -check -top clm_host_port
proc
flatten
opt_clean
select -set outputs w:o_lk_valid
select -assert-count 1 @outputs
select -set cone @outputs %ci*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr,$ff,$memwr,$memwr_v2,$mem,$mem_v2
select -assert-none @cone w:i_* %i
design -reset

read_slang -f rtl/clm_pmc.f --top clm_maint -G NUM_HOSTS=4 -G NUM_PORTS=2 -G DEV_AW=38
hierarchy -check -top clm_maint
proc
flatten
opt_clean
select -set outputs w:o_op_ready
select -assert-count 1 @outputs
select -set cone @outputs %ci*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr,$ff,$memwr,$memwr_v2,$mem,$mem_v2
select -assert-none @cone w:i_* %i
opt_dff
opt_clean
select -assert-min 1 w:i_host_pend_busy %co1 c:* %i
select -assert-none w:i_host_pend_busy %co1 c:* %i t:$sdff %d
design -reset

read_slang -f rtl/clm_pmc.f --top clm_mgmt -G NUM_HOSTS=4 -G NUM_PORTS=2 -G DEV_AW=38 -G FMAP_ENTRIES=512 -G OWN_ENTRIES=2048
hierarchy -check -top clm_mgmt
proc
flatten
opt_clean
select -set outputs w:o_done_ready
select -assert-count 1 @outputs
select -set cone @outputs %ci*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr,$ff,$memwr,$memwr_v2,$mem,$mem_v2
select -assert-none @cone w:i_* %i
