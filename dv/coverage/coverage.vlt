// -----------------------------------------------------------------------------
// coverage.vlt
// Waivers of the coverage builds
// -----------------------------------------------------------------------------

`verilator_config

// The line counters split the stage vectors of the rotator, which Verilator
// then reports as circular. The lint target checks the RTL without them.
lint_off -rule UNOPTFLAT -file "*/vmem/mvd_vmem_rotate.sv"
