// Lint waivers of the MAC unit test, each with its reason (Verilator configuration file).
`verilator_config

// Class members and the test interface's signals are written and read by class methods
// through a virtual interface; Verilator's usage analysis does not follow those accesses
// and reports the members and signals as undriven or unused.
lint_off -rule UNDRIVEN -file "*dv/unit/mac/od_mac_tb_*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mac/od_mac_tb_*"

// A covergroup's sample() arguments are reported as hiding the covergroup's own members of
// the same name, which Verilator creates from them.
lint_off -rule VARHIDDEN -file "*dv/unit/mac/od_mac_tb_coverage.svh"
