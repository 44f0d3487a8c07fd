`verilator_config

// bucket in-flight counts feed the handoff, which is not built yet
lint_off -rule PINCONNECTEMPTY -file "*/idl_top.sv" -match "*'inflight_zero'*"
lint_off -rule PINCONNECTEMPTY -file "*/idl_top.sv" -match "*'inflight'*"

// package constants of the hold queues, reserve storage and atomic unit, none of which is built yet
lint_off -rule UNUSEDPARAM -file "*/idl_pkg.sv" -match "*'HOLD_QUEUE_DEPTH'*"
lint_off -rule UNUSEDPARAM -file "*/idl_pkg.sv" -match "*'RSV_PLRU_W'*"
lint_off -rule UNUSEDPARAM -file "*/idl_pkg.sv" -match "*'ATOP_NONE'*"
lint_off -rule UNUSEDPARAM -file "*/idl_pkg.sv" -match "*'ATOP_STORE'*"

// the walker steal rate and the reserve enables are read by the maintenance walks and reserve storage, not built yet
lint_off -rule UNUSEDSIGNAL -file "*/idl_cfg_if.sv" -match "*'steal_rate'*"
lint_off -rule UNUSEDSIGNAL -file "*/idl_cfg_if.sv" -match "*'rsv_enable'*"

// the interface is sized for the largest build, and a build with fewer slices reads only its own bits
lint_off -rule UNUSEDSIGNAL -file "*/idl_cfg_if.sv" -match "*'slice_draining'*"

// the MSHR frees the entry on every fill report, installed or not, so the install flag has no reader
lint_off -rule UNUSEDSIGNAL -file "*/idl_fill_if.sv" -match "*'done_installed'*"

// the tag pipe acts on the replay flag of a merge report alone; the array poisons the line itself
lint_off -rule UNUSEDSIGNAL -file "*/idl_da_merge_if.sv" -match "*'done'*"

