# The I-Buff and prefetch engine under free request sources and sequencer
# state. Unbounded: no request at the head of the prefetch queue waits on a
# kernel that waits for its copy.
[options]
mode prove
multiclock off
timeout 3600

[engines]
abc pdr

[script]
read_slang -D FORMAL --top mvd_couple_copy_formal mvd_pkg.sv mvd_couple_progress_ram.sv mvd_ibuf.sv mvd_couple_copy_formal.sv
prep -top mvd_couple_copy_formal
setundef -zero -init w:* w:*choice_* %d

[files]
../rtl/pkg/mvd_pkg.sv
mvd_couple_progress_ram.sv
../rtl/couple/mvd_ibuf.sv
mvd_couple_copy_formal.sv
