[tasks]
prove

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top idl_hold_queue_formal idl_pkg.sv idl_line_req_if.sv idl_ram_1r1w.sv idl_hold_queue.sv idl_hold_queue_prop.sv idl_hold_queue_formal.sv
prep -top idl_hold_queue_formal
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
../rtl/idl_pkg.sv
../rtl/if/idl_line_req_if.sv
../rtl/common/idl_ram_1r1w.sv
../rtl/front/idl_hold_queue.sv
../rtl/check/idl_hold_queue_prop.sv
idl_hold_queue_formal.sv
