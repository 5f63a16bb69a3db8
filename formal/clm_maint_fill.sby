[tasks]
small

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G NUM_HOSTS=4 -G NUM_PORTS=2 -G DEV_AW=38 clm_pkg.sv clm_maint_walker.sv clm_maint.sv clm_maint_props.sv clm_maint_fill_props.sv --top clm_maint_fill_props
prep -top clm_maint_fill_props

[files]
../rtl/clm_pkg.sv
../rtl/clm_maint_walker.sv
../rtl/clm_maint.sv
clm_maint_props.sv
clm_maint_fill_props.sv
