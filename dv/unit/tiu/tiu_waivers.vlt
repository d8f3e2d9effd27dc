`verilator_config

// The bench keeps its reference in wide locals and compares through one
// 64-bit helper, so widths differ on purpose
lint_off -rule WIDTHEXPAND -file "*dv/unit/tiu/tb_*.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/tiu/tb_*.sv"

// Entry and word numbers are kept in int, of which the reference reads only
// the low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tiu/tb_*.sv" -match "*Bits of *"

// The counter bench loads the cycle count once, just below the carry into
// its upper half, which the run could not reach otherwise
lint_off -rule MULTIDRIVEN -file "*rtl/sys/mvd_counters.sv" -match "*'cycle_r'*"
