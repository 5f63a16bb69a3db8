[tasks]
tiny
small
large

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
tiny: read_slang -D FORMAL -G NUM_HOSTS=2 -G FMAP_ENTRIES=4 -G OWN_ENTRIES=4 clm_pkg.sv clm_ram_1p.sv clm_extent_map.sv clm_extent_map_props.sv --top clm_extent_map_props
small: read_slang -D FORMAL -G NUM_HOSTS=4 -G FMAP_ENTRIES=512 -G OWN_ENTRIES=2048 clm_pkg.sv clm_ram_1p.sv clm_extent_map.sv clm_extent_map_props.sv --top clm_extent_map_props
large: read_slang -D FORMAL -G NUM_HOSTS=16 -G FMAP_ENTRIES=2048 -G OWN_ENTRIES=16384 clm_pkg.sv clm_ram_1p.sv clm_extent_map.sv clm_extent_map_props.sv --top clm_extent_map_props
prep -top clm_extent_map_props

[files]
../rtl/clm_pkg.sv
../rtl/clm_ram_1p.sv
../rtl/clm_extent_map.sv
clm_extent_map_props.sv
