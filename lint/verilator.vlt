`verilator_config

// the interface is sized for the largest build, and a build with fewer slices reads only its own bits
lint_off -rule UNUSEDSIGNAL -file "*/idl_cfg_if.sv" -match "*'slice_draining'*"

// the tag pipe acts on the replay flag of a merge report alone, and the array poisons an
// uncorrectable line itself, so the report's uncorrectable flag has no reader
lint_off -rule UNUSEDSIGNAL -file "*/idl_da_merge_if.sv" -match "*'done'*"
