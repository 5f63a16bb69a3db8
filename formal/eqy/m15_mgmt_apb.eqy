# run from a folder that holds rtl/ and formal/ of the tree and mutant/rtl/, a copy of rtl/ with
# row m15 of the mutant table applied; PRDATA is compared where an apb master samples it
[gold]
read_slang -D SYNTHESIS rtl/clm_pkg.sv rtl/clm_mgmt_pkg.sv rtl/clm_fifo.sv rtl/clm_mgmt_apb.sv formal/eqy/clm_mgmt_apb_view.sv --top clm_mgmt_apb_view
prep -top clm_mgmt_apb_view
memory_map

[gate]
read_slang -D SYNTHESIS rtl/clm_pkg.sv rtl/clm_mgmt_pkg.sv rtl/clm_fifo.sv mutant/rtl/clm_mgmt_apb.sv formal/eqy/clm_mgmt_apb_view.sv --top clm_mgmt_apb_view
prep -top clm_mgmt_apb_view
memory_map

# the read data of an undefined address is zero only inside the decode, so the decode stays in
# the partition of PRDATA
# the access terms stay unmatched too, because a cut there lets them differ from PREADY, which
# comes from the same register
[match clm_mgmt_apb_view]
gold-nomatch u_apb.o_prdata
gold-nomatch slave_prdata
gold-nomatch u_apb.known
gold-nomatch u_apb.read_data
gold-nomatch u_apb.access
gold-nomatch u_apb.read_access
gate-nomatch u_apb.o_prdata
gate-nomatch slave_prdata
gate-nomatch u_apb.known
gate-nomatch u_apb.read_data
gate-nomatch u_apb.access
gate-nomatch u_apb.read_access

[strategy sat]
use sat
depth 5
