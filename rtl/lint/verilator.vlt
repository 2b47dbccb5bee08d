`verilator_config

// The package serves both blocks and every build, so each top uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/hsr_pkg.sv"

// Checkers read rst_n in disable iff, which Verilator counts as a synchronous use of the
// asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'"

// The last stage of the reset synchronizer is the asynchronous reset of the block and is also
// shifted on the clock, by design.
lint_off -rule SYNCASYNCNET -file "*/hsr_reset_sync.sv" -match "*sync_q'"

// The RAM wrappers take the reset of the unit around them only for their bound checkers.
lint_off -rule UNUSEDSIGNAL -file "*/hsr_ram_sp.sv" -match "*rst_n*"
lint_off -rule UNUSEDSIGNAL -file "*/hsr_ram_1r1w.sv" -match "*rst_n*"

// The port checkers count the edges of reset from a flag that starts at zero in simulation.
lint_off -rule PROCASSINIT -file "*/hsr_enc_chk.sv" -match "*reset_edge_seen*"
lint_off -rule PROCASSINIT -file "*/hsr_enc_splitter_chk.sv" -match "*reset_edge_seen*"
