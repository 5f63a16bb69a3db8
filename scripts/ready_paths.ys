read_slang -f rtl/clm_pmc.f --top clm_host_port
hierarchy -check -top clm_host_port
proc
flatten
opt_clean

select -assert-count 2 w:o_arready w:o_awready
select -set payload w:i_ar* w:i_aw* %u w:i_arvalid %d w:i_awvalid %d w:i_wvalid w:i_wdata w:i_wstrb w:i_wlast %u %u %u %u
select -assert-count 16 @payload

# input cone of the address-channel ready outputs, stopped at flops and memory writes
select -set ready_cone w:o_arready w:o_awready %ci*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr,$ff,$memwr,$memwr_v2,$mem,$mem_v2
select -assert-none @ready_cone @payload %i
