// =============================================================================
// slv_tb_waivers.vlt : lint waivers of the top-level testbench
// =============================================================================

`verilator_config

// Bus-functional models update their own state with blocking assignments
// inside clocked processes, and drive the block with nonblocking ones
lint_off -rule BLKSEQ -file "*dv/tb/*"

// Model arithmetic mixes int, longint and address widths on purpose
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// Task outputs and loop values that a caller may leave unread
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"

// Testbench state starts from declared values, with no reset
lint_off -rule PROCASSINIT -file "*dv/tb/*"

// Each package holds the classes of its own job
lint_off -rule DECLFILENAME -file "*dv/tb/slv_tb_*pkg.sv"

// The block resets asynchronously while the models sample the reset on the clock
lint_off -rule SYNCASYNCNET -file "*" -match "*u_env.rst_n'*"

// The APB clock's edges follow a computed delay, which is never zero
lint_off -rule ZERODLY -file "*dv/tb/slv_tb_env.sv"
