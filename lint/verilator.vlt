// Lint waivers of the project, each with its reason (Verilator configuration file).
`verilator_config

// The asynchronous reset is also the disable condition of the concurrent assertions
// (disable iff (!rst_ni)); that use is not a synchronous load of the reset net.
lint_off -rule SYNCASYNCNET

// The shared package defines the constants of every unit of the specification, including
// units not instantiated in a given configuration; an unused constant is not a defect.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/od_pkg.sv"

// The package's derivation functions take the whole configuration struct and read one field;
// the other fields of the argument are unused by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/od_pkg.sv" -match "*function variable*cfg*"

// Testbench only: the program loader writes the behavioural TCM RAM arrays hierarchically
// while reset holds the core, which Verilator reports as a second driver of the array.
lint_off -rule MULTIDRIVEN -file "*rtl/common/od_ram_1p.sv" -match "*od_tb_top.*mem_q*"

// Testbench only: the top-level testbench starts the two reset synchronizers of od_top out of
// reset (force and release before the resets fall), so that the debug unit's crossing reset,
// their AND, falls with an edge whatever the random initial state.
lint_off -rule MULTIDRIVEN -file "*rtl/common/od_reset_sync.sv" -match "*chain_q*"

// Unit testbenches only: the loop-buffer and align-unit benches leave the locked-line count
// (LBCTL.LOCKED) unconnected; their models do not follow it, and the loop buffer's assertion
// checks it in their runs.
lint_off -rule PINMISSING -file "*/od_loop_buffer_tb.sv" -match "*'lock_count_o'*"
lint_off -rule PINMISSING -file "*/od_align_tb.sv" -match "*'lb_locked_o'*"
