# Row 16: the legality check of trig.dis and bpop against the unchanged
# decoder. Both operations raise ILLEGAL as units not built whatever their
# fields, so the outputs of mvd_decode are expected to be equal. The
# internal legality and not-built vectors are not matched, so the proof
# compares the outputs of their cone as a whole. Run from the
# repository root after mutants/run.py has made the copy build/mutants/16/rtl.

[gold]
read_slang rtl/pkg/mvd_pkg.sv rtl/fe/mvd_decode.sv --top mvd_decode
prep -top mvd_decode
rename -hide w:legal w:not_built

[gate]
read_slang rtl/pkg/mvd_pkg.sv build/mutants/16/rtl/fe/mvd_decode.sv --top mvd_decode
prep -top mvd_decode
rename -hide w:legal w:not_built

[strategy sat]
use sat
depth 1
