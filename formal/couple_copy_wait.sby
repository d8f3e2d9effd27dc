# The I-Buff and prefetch engine under free request sources and sequencer
# state. Bounded: the wait of a kernel for its copy, to the depth that
# completes in about 10 minutes of one core.
[options]
mode bmc
depth 33
multiclock off
timeout 3600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D COPY_WAIT --top mvd_couple_copy_formal mvd_pkg.sv mvd_couple_progress_ram.sv mvd_ibuf.sv mvd_couple_copy_formal.sv
prep -top mvd_couple_copy_formal
setundef -zero -init w:* w:*choice_* %d

[files]
../rtl/pkg/mvd_pkg.sv
mvd_couple_progress_ram.sv
../rtl/couple/mvd_ibuf.sv
mvd_couple_copy_formal.sv
