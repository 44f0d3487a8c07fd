[tasks]
index
reset

[options]
mode prove
depth 2
timeout 600

[engines]
index: smtbmc yices
reset: smtbmc bitwuzla

[script]
index: read_slang -DFORMAL -DSYNTHESIS --top idl_mshr_formal -G LEGAL_PIPE=0 idl_pkg.sv idl_fill_if.sv idl_mem_req_if.sv idl_mem_rsp_if.sv idl_mshr_cmd_if.sv idl_slice_rsp_if.sv idl_fifo.sv idl_ram_1r1w_cut.sv idl_rr_arb.sv idl_atomic.sv idl_mshr.sv idl_mshr_formal.sv
reset: read_slang -DFORMAL -DSYNTHESIS --top idl_mshr_formal -G LEGAL_PIPE=1 idl_pkg.sv idl_fill_if.sv idl_mem_req_if.sv idl_mem_rsp_if.sv idl_mshr_cmd_if.sv idl_slice_rsp_if.sv idl_fifo.sv idl_ram_1r1w_cut.sv idl_rr_arb.sv idl_atomic.sv idl_mshr.sv idl_mshr_formal.sv
prep -top idl_mshr_formal
flatten
setundef -undriven -anyseq
memory_map
opt -fast
splitcells
opt_clean

[files]
../rtl/idl_pkg.sv
../rtl/if/idl_fill_if.sv
../rtl/if/idl_mem_req_if.sv
../rtl/if/idl_mem_rsp_if.sv
../rtl/if/idl_mshr_cmd_if.sv
../rtl/if/idl_slice_rsp_if.sv
../rtl/common/idl_fifo.sv
idl_ram_1r1w_cut.sv
../rtl/common/idl_rr_arb.sv
../rtl/slice/idl_atomic.sv
../rtl/slice/idl_mshr.sv
idl_mshr_formal.sv
