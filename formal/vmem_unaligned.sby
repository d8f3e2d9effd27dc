[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 11
multiclock off
timeout 3600

[engines]
bmc: abc bmc3

[script]
read_slang -D FORMAL --top mvd_vmem_formal mvd_pkg.sv mvd_ram_sp_mask_formal.sv mvd_parity.sv mvd_vmem_rotate.sv mvd_vmem_stbuf.sv mvd_vmem_half.sv mvd_vagu.sv mvd_mem_share.sv mvd_vmem.sv mvd_vmem_formal.sv
prep -top mvd_vmem_formal

[files]
../rtl/pkg/mvd_pkg.sv
mvd_ram_sp_mask_formal.sv
../rtl/vmem/mvd_parity.sv
../rtl/vmem/mvd_vmem_rotate.sv
../rtl/vmem/mvd_vmem_stbuf.sv
../rtl/vmem/mvd_vmem_half.sv
../rtl/vmem/mvd_vagu.sv
../rtl/common/mvd_mem_share.sv
../rtl/vmem/mvd_vmem.sv
mvd_vmem_formal.sv
