[tasks]
prove

[options]
prove: mode prove
multiclock off
timeout 3600

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL --top mvd_mmrf_formal mvd_pkg.sv mvd_mmrf_pkg.sv mvd_mmrf_array.sv mvd_mmrf.sv mvd_mmrf_formal.sv
prep -top mvd_mmrf_formal

[files]
../rtl/pkg/mvd_pkg.sv
../rtl/mmrf/mvd_mmrf_pkg.sv
../rtl/mmrf/mvd_mmrf_array.sv
../rtl/mmrf/mvd_mmrf.sv
mvd_mmrf_formal.sv
