[tasks]
prove

[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top idl_rr_grouped_formal idl_rr_arb.sv idl_rr_arb_grouped.sv idl_rr_grouped_formal.sv
prep -top idl_rr_grouped_formal
flatten
opt -fast
opt_clean

[files]
../rtl/common/idl_rr_arb.sv
../rtl/common/idl_rr_arb_grouped.sv
idl_rr_grouped_formal.sv
