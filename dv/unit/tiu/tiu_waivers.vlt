`verilator_config

// The bench keeps its reference in wide locals and compares through one
// 64-bit helper, so widths differ on purpose
lint_off -rule WIDTHEXPAND -file "*dv/unit/tiu/tb_tiu.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/tiu/tb_tiu.sv"

// Entry and word numbers are kept in int, of which the reference reads only
// the low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tiu/tb_tiu.sv" -match "*Bits of *"
