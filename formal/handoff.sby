[tasks]
bmc_0 bmc w0
bmc_1 bmc w1
bmc_255 bmc w255
cover_1 cover w1
cover_drain_1 cover_long w1d
prove_1 prove w1
induct_1 induct w1l

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16
cover_long: mode cover
cover_long: depth 20
prove: mode prove
induct: mode prove
induct: depth 2
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices
cover_long: smtbmc yices
prove: abc pdr
induct: smtbmc yices

[script]
w0: read_slang -DFORMAL -DSYNTHESIS -G WATCH=0 --top idl_fabric_formal idl_pkg.sv idl_line_req_if.sv idl_retire_if.sv idl_bucket_ctl_if.sv idl_fifo.sv idl_ram_1r1w.sv idl_rr_arb.sv idl_bucket_map.sv idl_hold_queue.sv idl_xbar_req.sv idl_handoff_prop.sv idl_hold_queue_prop.sv idl_fabric_formal.sv
w1: read_slang -DFORMAL -DSYNTHESIS -G WATCH=1 --top idl_fabric_formal idl_pkg.sv idl_line_req_if.sv idl_retire_if.sv idl_bucket_ctl_if.sv idl_fifo.sv idl_ram_1r1w.sv idl_rr_arb.sv idl_bucket_map.sv idl_hold_queue.sv idl_xbar_req.sv idl_handoff_prop.sv idl_hold_queue_prop.sv idl_fabric_formal.sv
w1l: read_slang -DFORMAL -DHANDOFF_LEMMAS -DSYNTHESIS -G WATCH=1 --top idl_fabric_formal idl_pkg.sv idl_line_req_if.sv idl_retire_if.sv idl_bucket_ctl_if.sv idl_fifo.sv idl_ram_1r1w.sv idl_rr_arb.sv idl_bucket_map.sv idl_hold_queue.sv idl_xbar_req.sv idl_handoff_prop.sv idl_hold_queue_prop.sv idl_fabric_formal.sv
w1d: read_slang -DFORMAL -DCOVER_DRAINED_MOVE -DSYNTHESIS -G WATCH=1 --top idl_fabric_formal idl_pkg.sv idl_line_req_if.sv idl_retire_if.sv idl_bucket_ctl_if.sv idl_fifo.sv idl_ram_1r1w.sv idl_rr_arb.sv idl_bucket_map.sv idl_hold_queue.sv idl_xbar_req.sv idl_handoff_prop.sv idl_hold_queue_prop.sv idl_fabric_formal.sv
w255: read_slang -DFORMAL -DSYNTHESIS -G WATCH=255 --top idl_fabric_formal idl_pkg.sv idl_line_req_if.sv idl_retire_if.sv idl_bucket_ctl_if.sv idl_fifo.sv idl_ram_1r1w.sv idl_rr_arb.sv idl_bucket_map.sv idl_hold_queue.sv idl_xbar_req.sv idl_handoff_prop.sv idl_hold_queue_prop.sv idl_fabric_formal.sv
prep -top idl_fabric_formal
flatten
memory_map
opt -fast
splitcells
opt_clean

[files]
../rtl/idl_pkg.sv
../rtl/if/idl_line_req_if.sv
../rtl/if/idl_retire_if.sv
../rtl/if/idl_bucket_ctl_if.sv
../rtl/common/idl_fifo.sv
../rtl/common/idl_ram_1r1w.sv
../rtl/common/idl_rr_arb.sv
../rtl/front/idl_bucket_map.sv
../rtl/front/idl_hold_queue.sv
../rtl/front/idl_xbar_req.sv
../rtl/check/idl_handoff_prop.sv
../rtl/check/idl_hold_queue_prop.sv
idl_fabric_formal.sv
