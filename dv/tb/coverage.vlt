// Settings of the coverage build only (make coverage) for Verilator, each with its reason.
`verilator_config

// Line coverage puts a counter into every branch of a block, and Verilator then keeps the
// block whole instead of splitting it by the variables it assigns. The debug run control's
// state-machine block assigns both d_block_o and the skip flag that reads issue_count_i, so
// whole it closes a loop through the issue logic (issue_count, d_block, the D instructions,
// issue) that the ordinary build does not have. Verilator schedules such a loop as hybrid
// logic, and the issue unit's count was then left at its value of an earlier cycle, which
// a_count_le_valid reported. Without counters in this file the block is split again and the
// loop is gone; its lines are excluded from the figures (dv/tb/coverage_exclusions.txt).
coverage_off -file "*rtl/core/od_dbg_ctrl.sv"
