`verilator_config

// RTL waivers of the MMRF stand in lint/verilator.vlt

// Coverage counts the RTL only
coverage_off -file "*dv/unit/mmrf/*"

// Integer locals of the testbench use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mmrf/*.sv"
