[tasks]
prove_0 prove w0
prove_1 prove w1
prove_255 prove w255

[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc boolector

[script]
w0: read_slang -DFORMAL -DSYNTHESIS -G WATCH=0 --top idl_bucket_map_formal idl_pkg.sv idl_retire_if.sv idl_bucket_ctl_if.sv idl_bucket_map.sv idl_bucket_map_formal.sv
w1: read_slang -DFORMAL -DSYNTHESIS -G WATCH=1 --top idl_bucket_map_formal idl_pkg.sv idl_retire_if.sv idl_bucket_ctl_if.sv idl_bucket_map.sv idl_bucket_map_formal.sv
w255: read_slang -DFORMAL -DSYNTHESIS -G WATCH=255 --top idl_bucket_map_formal idl_pkg.sv idl_retire_if.sv idl_bucket_ctl_if.sv idl_bucket_map.sv idl_bucket_map_formal.sv
prep -top idl_bucket_map_formal
flatten
opt_clean

[files]
../rtl/idl_pkg.sv
../rtl/if/idl_retire_if.sv
../rtl/if/idl_bucket_ctl_if.sv
../rtl/front/idl_bucket_map.sv
idl_bucket_map_formal.sv
