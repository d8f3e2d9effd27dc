`verilator_config

// The package holds the constants of every unit, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*/pkg/mvd_pkg.sv"

// Decoded slot structures travel whole through the lane pipeline, and each
// stage reads only its own fields. Synthesis removes the rest.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/mvd_*.sv" -match "*Bits of signal are not used: 'i_ctl*"

// The issue word carries the PC and stream bit for other units and the trace
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/mvd_lane_array.sv" -match "*'i_vec'*"

// The VL slot format is decoded for its predicate, grain and register only
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/mvd_lane_array.sv" -match "*'fmt'*"

// The RAM package holds the macro tables of both wrappers, and a build that
// instantiates neither wrapper leaves them unused
lint_off -rule UNUSEDPARAM -file "*/common/mvd_ram_pkg.sv"

// The helpers of the TIU window take a whole write, and each reads only the
// fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/tiu/mvd_tiu_pkg.sv" -match "*function variable*'wr'*"
