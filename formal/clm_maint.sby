[tasks]
small
large

[options]
mode prove
small: depth 10
large: depth 4

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -G NUM_HOSTS=4 -G NUM_PORTS=2 -G DEV_AW=38 clm_pkg.sv clm_maint_walker.sv clm_maint.sv clm_maint_props.sv --top clm_maint_props
large: read_slang -D FORMAL -G NUM_HOSTS=16 -G NUM_PORTS=8 -G DEV_AW=42 clm_pkg.sv clm_maint_walker.sv clm_maint.sv clm_maint_props.sv --top clm_maint_props
prep -top clm_maint_props

[files]
../rtl/clm_pkg.sv
../rtl/clm_maint_walker.sv
../rtl/clm_maint.sv
clm_maint_props.sv
