[tasks]
prove

[options]
mode prove
depth 10
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top idl_replay_free_formal idl_pkg.sv idl_tag_pipe_pkg.sv idl_ram_1r1w_cut.sv idl_tag_pipe_replay.sv idl_replay_free_formal.sv
prep -top idl_replay_free_formal
flatten
setundef -undriven -anyseq
memory_map
opt -fast
splitcells
opt_clean

[files]
../rtl/idl_pkg.sv
../rtl/slice/idl_tag_pipe_pkg.sv
idl_ram_1r1w_cut.sv
../rtl/slice/idl_tag_pipe_replay.sv
idl_replay_free_formal.sv
