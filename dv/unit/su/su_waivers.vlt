`verilator_config

// The testbench builds slot words and model results from int fields and
// enum codes, and truncates or extends them on purpose
lint_off -rule WIDTHEXPAND -file "*dv/unit/su/tb_scalar.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/su/tb_scalar.sv"

// Encoder arguments are ints of which only the field width is used
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/su/tb_scalar.sv"

// Scenario counters are sampled with blocking updates on the falling edge
lint_off -rule BLKSEQ -file "*dv/unit/su/tb_scalar.sv"
