`verilator_config

// RTL waivers of the lane array stand in lint/verilator.vlt

// Class members of the testbench are read and written through handles, which
// the lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/lane/*.sv"
lint_off -rule UNDRIVEN -file "*dv/unit/lane/*.sv"

// Classes of the testbench sit in the files of the modules and packages that
// use them
lint_off -rule DECLFILENAME -file "*dv/unit/lane/*.sv"

// Coverage counts the RTL only
coverage_off -file "*dv/unit/lane/*"
