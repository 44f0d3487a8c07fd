[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top idl_mem_chan_formal idl_pkg.sv idl_fifo.sv idl_rr_arb.sv idl_ram_1r1w.sv idl_mem_port_take.sv idl_mem_port_track.sv idl_mem_port_chan.sv idl_mem_order_prop.sv idl_mem_port_track_chk.sv idl_mem_port_issue_chk.sv idl_mem_chan_formal.sv
prep -top idl_mem_chan_formal
flatten
memory_map
opt -fast
opt_clean

[files]
../rtl/idl_pkg.sv
../rtl/common/idl_fifo.sv
../rtl/common/idl_rr_arb.sv
../rtl/common/idl_ram_1r1w.sv
../rtl/front/idl_mem_port_take.sv
../rtl/front/idl_mem_port_track.sv
../rtl/front/idl_mem_port_chan.sv
../rtl/check/idl_mem_order_prop.sv
../rtl/check/idl_mem_port_track_chk.sv
../rtl/check/idl_mem_port_issue_chk.sv
idl_mem_chan_formal.sv
