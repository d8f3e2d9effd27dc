# The I-Buff and prefetch engine under free request sources and sequencer
# state. Cover: long waits of a kernel for its copy are reached, of a held
# start_l and of a resumed kernel.
[options]
mode cover
depth 30
multiclock off
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top mvd_couple_copy_formal mvd_pkg.sv mvd_couple_progress_ram.sv mvd_ibuf.sv mvd_couple_copy_formal.sv
prep -top mvd_couple_copy_formal
setundef -zero -init w:* w:*choice_* %d

[files]
../rtl/pkg/mvd_pkg.sv
mvd_couple_progress_ram.sv
../rtl/couple/mvd_ibuf.sv
mvd_couple_copy_formal.sv
