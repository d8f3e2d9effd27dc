[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc boolector

[script]
read_slang -D FORMAL --top mvd_mmrf_formal mvd_pkg.sv mvd_mmrf_pkg.sv mvd_mmrf_array.sv mvd_mmrf.sv mvd_mmrf_formal.sv
prep -top mvd_mmrf_formal

[files]
../rtl/pkg/mvd_pkg.sv
../rtl/mmrf/mvd_mmrf_pkg.sv
../rtl/mmrf/mvd_mmrf_array.sv
../rtl/mmrf/mvd_mmrf.sv
mvd_mmrf_formal.sv
