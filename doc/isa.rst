==============================
Meilen-VDSP Instruction Set
==============================

1 Encoding Rules
================

Every slot word has a 6-bit opcode in bits [31:26]. Opcode 0 is NOP, and a slot
word with opcode 0 and any other bit set is illegal. Each slot has its own opcode
table, so the same opcode means different operations in different slots. An
opcode not listed for a slot, a function code not listed for an operation, or a
field marked zero that is not zero is an illegal encoding (decode trap 1).

The scalar slots S0, S1, SLS and CTL carry a predicate in bits [25:22]: bit 25
negates and bits [24:22] name p0 to p7. An operation whose predicate is false
has no effect at all (no write, no trap, no push, no branch). The vector slots
carry a vector predicate vp0 to vp7 in bits [25:23], which masks the bytes that
the operation writes (vp0 enables every byte).

Immediates are sign-extended unless the table says otherwise. Register fields
name r0 to r63 (6 bits) or v0 to v31 (5 bits). Assembler syntax follows each
table. Optional predicates are written before the operation, as ``(p2)`` or
``(!p2)``.

2 Scalar Compute Slots (S0, S1)
===============================

The scalar compute slots use three formats, shown in the following table.

======  ======  ======  ========  ====================================
Format  31:26   25:22   21:16     15:0
======  ======  ======  ========  ====================================
R       op      pred    rd        rs1 [15:10], rs2 [9:4], fn [3:0]
I       op      pred    rd        rs1 [15:10], imm10 [9:0]
U       op      pred    rd        imm16 [15:0]
======  ======  ======  ========  ====================================

The opcodes of S0 and S1 are listed in the following table.

======  ======  =====  ==========================================================
Opcode  Name    Form   Operation
======  ======  =====  ==========================================================
0x01    alu     R      rd = rs1 fn rs2 (function codes below)
0x02    addi    I      rd = rs1 + imm10
0x03    andi    I      rd = rs1 & imm10
0x04    ori     I      rd = rs1 | imm10
0x05    xori    I      rd = rs1 ^ imm10
0x06    slli    I      rd = rs1 << imm10[4:0], imm10[9:5] zero
0x07    srli    I      rd = rs1 >> imm10[4:0] logical, imm10[9:5] zero
0x08    srai    I      rd = rs1 >> imm10[4:0] arithmetic, imm10[9:5] zero
0x09    movi    U      rd = imm16 sign-extended
0x0A    movhi   U      rd = {imm16, rd[15:0]} (reads rd)
0x0B    cmp     R      p[rd[2:0]] = rs1 cond rs2, cond = rd[5:3], fn zero
0x0C    cmpi    I      p[rd[2:0]] = rs1 cond imm10, cond = rd[5:3]
0x0D    plog    R      p[rd[2:0]] = p[rs1[2:0]] fn p[rs2[2:0]], upper bits zero
0x0E    mul     R      S0 only: MAC operations, fn below, latency 3
0x0F    bpush   R      S1 only: push rs1 to the BCQ, rd, rs2 and fn zero
======  ======  =====  ==========================================================

The ALU function codes (``alu``, fn) are listed in the following table. Shifts use
rs2[4:0]. ``clz`` and ``abs`` read rs1 only, and rs2 must be zero.

====  =====  ================================
fn    Name   Result
====  =====  ================================
0     add    rs1 + rs2
1     sub    rs1 - rs2
2     and    rs1 & rs2
3     or     rs1 | rs2
4     xor    rs1 ^ rs2
5     sll    rs1 << rs2[4:0]
6     srl    logical right shift
7     sra    arithmetic right shift
8     slt    signed rs1 < rs2 ? 1 : 0
9     sltu   unsigned rs1 < rs2 ? 1 : 0
10    min    signed minimum
11    max    signed maximum
12    minu   unsigned minimum
13    maxu   unsigned maximum
14    clz    leading zeros of rs1 (32 for 0)
15    abs    absolute value, wrapping at -2^31
====  =====  ================================

The compare conditions (``cmp``, ``cmpi``, rd[5:3]) are eq (0), ne (1), lt (2),
ge (3), ltu (4) and geu (5). Codes 6 and 7 are illegal. A write to p0 is
discarded. The predicate functions (``plog``, fn) are and (0), or (1), xor (2) and
andn (3, p[rs1] & !p[rs2]).

The MAC functions (``mul``, fn) are mul (0, low 32 bits), mac (1, rd + rs1 x rs2),
msu (2, rd - rs1 x rs2), mulh (3, signed high 32 bits) and mulhu (4, unsigned high
32 bits). The MAC result has latency 3.

Assembler syntax: ``add r1, r2, r3``, ``addi r1, r2, -5``, ``movi r4, 0x1234``,
``cmp.lt p1, r2, r3``, ``cmpi.eq p2, r2, 7``, ``pand p3, p1, p2``,
``mac r5, r6, r7``, ``bpush r9``. ``mov rd, rs`` is ``addi rd, rs, 0``.

3 Scalar Load-Store Slot (SLS)
==============================

The SLS slot uses the I format for base plus offset and post-modify, and the R
format for base plus index. For a store, the rd field names the data register.
The effective address is a byte address in the SLS map of the memory map. A
halfword access must be 2-byte aligned and a word access 4-byte aligned.

======  ========  =====  ======================================================
Opcode  Name      Form   Operation
======  ========  =====  ======================================================
0x01    ldb       I      rd = sext(DMEM byte [rs1 + imm10])
0x02    ldbu      I      rd = zext(byte)
0x03    ldh       I      rd = sext(halfword)
0x04    ldhu      I      rd = zext(halfword)
0x05    ldw       I      rd = word
0x06    stb       I      byte [rs1 + imm10] = rd[7:0]
0x07    sth       I      halfword = rd[15:0]
0x08    stw       I      word = rd
0x09    ldb.pm    I      address rs1, then rs1 = rs1 + imm10
0x0A    ldbu.pm   I      as above
0x0B    ldh.pm    I      as above
0x0C    ldhu.pm   I      as above
0x0D    ldw.pm    I      as above
0x0E    stb.pm    I      as above
0x0F    sth.pm    I      as above
0x10    stw.pm    I      as above
0x11    ld.x      R      rd = load [rs1 + rs2], size in fn
0x12    st.x      R      store [rs1 + rs2] = rd, size in fn
======  ========  =====  ======================================================

The size codes of ``ld.x`` and ``st.x`` (fn) are b (0), bu (1), h (2), hu (3) and
w (4). ``st.x`` takes only 0, 2 and 4. A post-modify load with rd equal to rs1 is
illegal. The base update of a post-modify access has latency 1 and is written
even when the access traps only if the trap is not taken (a precise trap cancels
it).

Assembler syntax: ``ldw r4, [r2+8]``, ``sth r5, [r2-2]``, ``ldw.pm r4, [r2], 4``,
``ld.x.hu r4, [r2+r3]``, ``st.x.w r4, [r2+r3]``.

4 Control Slot (CTL)
====================

The CTL slot uses the fields shown with each operation in the following table.
Packet addresses are absolute 11-bit values. A kernel descriptor is a start packet
kstart [17:7] and a count kcount [6:0], where 0 means 128.

======  ===========  ==================================================================
Opcode  Name         Fields and operation
======  ===========  ==================================================================
0x01    br           target [10:0], [21:11] zero: PC = target
0x02    jal          rd [21:16], target [10:0], [15:11] zero: rd = PC + 1, PC = target
0x03    jr           rs1 [15:10], other bits zero: PC = rs1[10:0]
0x04    loop         see below
0x05    csrr         rd [21:16], csr [11:0], [15:12] zero: rd = CSR
0x06    csrw         rs [21:16], csr [11:0], [15:12] zero: CSR = rs
0x07    halt         other bits zero: stop both streams after this packet
0x08    rti          other bits zero: return from a trap or interrupt
0x09    wait         other bits zero: hold until the SIMD side is idle, tight mode
0x0A    start_l      kernel descriptor [17:0], [21:18] zero
0x0B    vrel         other bits zero: enter loose mode with the sequencer idle
0x0C    ibpf         kernel descriptor [17:0], [21:18] zero
0x0D    trig.arm     not predicated: q [25:23], rt [22:18], descriptor [17:0]
0x0E    trig.dis     q [2:0], other bits zero
0x0F    bpop         va [2:0], other bits zero: VA_ADDR[va] = BCQ head
0x10    trig.arm     literal time, not predicated: q [25:23], [22:18] zero,
                     descriptor [17:0]
======  ===========  ==================================================================

``loop`` fields: lid [21] (0 for LP0, 1 for LP1), imm [20] (1 if the count is an
immediate), start offset [19:16] (1 to 15), end offset [15:6] (3 to 1023) and
count [5:0], a register rs or, with imm set, an immediate of 0 to 63. START and
END are the ``loop`` packet's PC plus the offsets. A register count uses bits
[15:0] of rs. In a kernel packet ``loop`` sets SLP0 or SLP1 of the sequencer,
with addresses taken in the kernel's IMEM addresses.

``trig.arm`` takes its 64-bit time from the register pair r(2 rt + 1):r(2 rt)
and is not predicated, so bits [25:23] hold the queue entry instead. The literal
form (opcode 0x10) takes the time from its own packet instead: the S0 slot word
is bits [31:0] of the time and the S1 slot word bits [63:32]. In such a packet
S0 and S1 are data, not operations. They have no effect, and they are not checked
for illegal encodings. Both forms arm the entry at commit, as described in the
Meilen-VDSP Programming Model, section 7, and an entry that is already armed
takes the new time and kernel.

The operations allowed in a kernel packet's CTL slot are NOP, ``loop`` and
``bpop``. In a kernel packet both must carry the predicate p0, and ``loop`` must
take an immediate count, because the SRF ports of the CTL slot belong to the SU.

Assembler syntax: ``br label``, ``(p1) br label``, ``jal r63, label``, ``jr r63``,
``loop lp0, r4, start_label, end_label``, ``loop lp1, 16, start_label,
end_label``, ``csrr r4, BEXP``, ``csrw VA_ADDR0, r5``, ``start_l kb_fft, 96``,
``ibpf kb_fft, 96``, ``trig.arm q0, r4, kb_chest, 96``, ``trig.arm q0, 0x1_0000,
kb_chest``, ``bpop va2``. A number as the second operand of ``trig.arm`` selects
the literal form, and the assembler places it in S0 and S1, which must then be
empty in the source. A register operand names the even register of the pair. A
kernel named without a count takes the count from its definition.

5 Vector Compute Slots (V0, V1)
===============================

5.1 Format
----------

Both vector compute slots use one format, shown in the following table.

======  =====  =====  =====  ======  =====  =====
31:26   25:23  22:18  17:13  12:7    6:5    4:0
======  =====  =====  =====  ======  =====  =====
op      vp     vd     va     b       grain  fn
======  =====  =====  =====  ======  =====  =====

The b field names vb in b[4:0] (b[5] zero) in the ``.vv`` form, a scalar register
rs in the ``.vs`` form, and is zero in the ``.vq`` form, whose scalar operand is
popped from the BCQ. A scalar operand is broadcast to every element at the
operation's grain (its low byte, halfword or the whole word). The complex
operations (functions 19 to 22, ``vcmac``, ``vcmul``) take the whole word as one
complex sample. The grain is byte
(0), halfword (1) or word (2), and 3 is illegal. Complex operations treat a word
as a complex sample with the real part in bits [15:0] and the imaginary part in
bits [31:16], and need grain 1.

5.2 Opcodes
-----------

The vector compute opcodes are listed in the following table. Every one has
latency 4 unless noted.

======  =========  ==========================================================
Opcode  Name       Operation
======  =========  ==========================================================
0x01    valu.vv    vd = va fn vb (ALU functions below)
0x02    valu.vs    vd = va fn rs
0x03    valu.vq    vd = va fn BCQ pop
0x04    vcmp.vv    vp[vd[2:0]] = va cond vb per element, vd[4:3] zero
0x05    vcmp.vs    as above with rs
0x06    vcmp.vq    as above with a BCQ pop
0x07    vsel       vd = vp ? va : vb per byte, vp selects and does not mask
0x08    vacs       vd = max(va + vb, va - vb) saturated, decision to vp[fn[2:0]]
0x09    vbfly      (vd, vd + 1) = (va + t, va - t), t = vb or -j x vb
0x0A    vcmac.vv   acc[vd[1:0]] (+ or -)= va x vb, complex
0x0B    vcmac.vs   as above with rs
0x0C    vcmac.vq   as above with a BCQ pop
0x0D    vcmul.vv   vd = round(va x vb), complex
0x0E    vcmul.vs   as above with rs
0x0F    vcmul.vq   as above with a BCQ pop
0x10    vcbfly     (vd, vd + 1) = (a + w x b, a - w x b), a = va, b = va + 1, w = vb
0x11    vacc.rd    vd = sat(round(acc[va[1:0]] >> fn)), complex
0x12    vbfp       block floating point control, fn below
0x13    vmov.s     rd = word of lane fn[3:0] of va, rd in b (SRF, tight mode)
0x14    vred       rd = reduction of the words of va, rd in b (SRF, tight mode)
0x15    vshuf      vd = shuffle of va by template b[5:0] at the grain
0x16    vtm.wr     template b[5:0] = bytes 0 to 47 of va
0x17    mcfg       MMRF order = fn[1:0]: 16x16 (0), 8x8 (1), 4x4 (2)
0x18    mrd        vd = MMRF access (matrix K = b[3:0], index J = va[3:0])
0x19    mwr        MMRF access = va (matrix K = b[3:0], index J = vd[3:0])
0x1A    vmulq.vv   vd = sat(round(va x vb >> 15)) per halfword
0x1B    vmulq.vs   as above with rs
0x1C    vshadd     vd = shuffle(va, b[5:0]) + vb, vb in fn, wrapping
0x1D    vshadds    vd = shuffle(va, b[5:0]) + vb, vb in fn, saturated
0x1E    vshsubs    vd = shuffle(va, b[5:0]) - vb, vb in fn, saturated
0x1F    vaddsh.vv  vd = sat((va + vb + r) >> s), shift s in fn
0x20    vaddsh.vs  as above with rs
0x21    vaddsh.vq  as above with a BCQ pop
0x22    vsubsh.vv  vd = sat((va - vb + r) >> s), shift s in fn
0x23    vsubsh.vs  as above with rs
0x24    vsubsh.vq  as above with a BCQ pop
======  =========  ==========================================================

The register pairs of ``vbfly`` and ``vcbfly`` need an even vd (and an even va
for ``vcbfly``). ``vmov.s`` and ``vred`` write the SRF with latency 4 and are
illegal in a kernel packet. The lane of ``vmov.s`` must be below ``LANES``. ``mrd`` and ``mwr`` select a row (fn = 0) or a
column (fn = 1) and need the other fn bits, the grain and the predicate zero.
``mwr`` has latency 6.

5.3 ALU functions
-----------------

The ALU functions of ``valu`` are listed in the following table. Shifts use the
low bits of each element of the second operand (3, 4 or 5 bits). Saturating
operations are signed. Functions 19 to 22 are complex and need grain 1.

====  ======  ==============================================
fn    Name    Result per element
====  ======  ==============================================
0     add     a + b, wrapping
1     sub     a - b, wrapping
2     adds    a + b, saturated
3     subs    a - b, saturated
4     and     a & b
5     or      a | b
6     xor     a ^ b
7     andn    a & ~b
8     sll     a << b
9     srl     logical right shift
10    sra     arithmetic right shift
11    srar    arithmetic right shift, rounded half up
12    min     signed minimum
13    max     signed maximum
14    minu    unsigned minimum
15    maxu    unsigned maximum
16    abs     absolute value of a, saturated
17    neg     -a, saturated
18    mov     b (with a scalar operand, a broadcast)
19    cadd    complex a + b, saturated parts
20    csub    complex a - b, saturated parts
21    cconj   conjugate of a, saturated
22    cmulj   -j x a, saturated
====  ======  ==============================================

The compare conditions of ``vcmp`` (fn) are eq (0), ne (1), lt (2), le (3),
gt (4), ge (5), ltu (6) and geu (7). Every byte of a true element is set in the
destination predicate, and bytes that vp masks keep their value. A write to vp0 is
discarded. ``vacs`` sets the bytes of an element in vp[fn[2:0]] when va - vb is
greater than va + vb, and needs grain 1 or 2.

5.4 Complex multiply and accumulate
-----------------------------------

The complex operations use 16-bit parts. A product is exact (33 bits per part),
and a round adds half of the last kept bit before an arithmetic shift. A
saturation clamps to -32768 and 32767.

``vcmul``: re = sat((ar br - ai bi + 2^14) >> 15), im = sat((ar bi + ai br + 2^14)
>> 15). fn[0] conjugates b.

``vcmac``: fn[0] conjugates b, fn[1] subtracts the product, and fn[2] replaces the
accumulator instead of adding. The real part of an accumulator is written when
the predicate bit of byte 0 of its lane word is set, and the imaginary part when
that of byte 2 is set. Each part of an accumulator is 40 bits and wraps
on overflow. V0 and V1 may both issue ``vcmac`` in one packet into different
accumulators.

``vacc.rd``: each part is sat((acc + 2^(fn - 1)) >> fn) for a shift fn of 1 to
31, and sat(acc) for 0.

``vmulq``: sat((a b + 2^14) >> 15) per halfword, with -32768 x -32768 giving
32767.

5.5 Butterflies and block floating point
----------------------------------------

``vbfly`` fn bits are: [0] multiply vb by -j, [1] scale register (SC0 or SC1),
[2] apply the scale. With the scale applied each part is sat((x + r) >> s), where
s is the scale register, x is the 17-bit sum or difference and r is 2^(s - 1) for
s above 0. Without it each part is sat(x).

``vcbfly`` fn bits are the same, with bit 0 multiplying w by -j. Each part is
computed as a = a x 2^15 plus or minus the exact product w x b, and then
sat((x + 2^(14 + s)) >> (15 + s)), with s = 0 when the scale is not applied.

Every ``vbfly`` and ``vcbfly`` ORs the absolute value of each 16-bit part it
writes (32767 for -32768) into the sticky magnitude of its lane. The ``vbfp``
functions (fn) are:

====  ===========  =============================================================
fn    Name         Operation
====  ===========  =============================================================
0     vbfp.red0    m = OR of every lane's sticky magnitude,
                   SC0 = clamp(bitlen(m) - 13, 0, 3), BEXP = BEXP + SC0,
                   every sticky magnitude cleared
1     vbfp.red1    the same into SC1
2     vbfp.clr     every sticky magnitude cleared
====  ===========  =============================================================

A ``vbfp.red0`` or ``vbfp.red1`` includes in m every butterfly issued before it
or in its own packet, and a butterfly's sticky update counts only the parts that
its predicate writes. When V0 and V1 both reduce in one packet, both scale
registers are written and BEXP adds both scales. A ``vbfp`` result takes
precedence over a ``csrw`` of the same register that commits in the same cycle.
``vbfp`` takes no operands, and its register fields, grain and predicate are zero.

5.6 Reductions and shuffles
---------------------------

``vred`` (fn) computes the wrapping sum (0), the signed maximum (1), the signed
minimum (2) or the OR (3) of the words of every lane. ``vshuf`` writes output
element i (at the grain) with source element T[i], where T[i] is field i of the
template: bits [6i+5:6i] at byte grain (64 fields), [5i+4:5i] at halfword grain
(32 fields) and [4i+3:4i] at word grain (16 fields). The fields are given for
16 lanes. At 4 lanes the field widths are 4, 3 and 2 bits.

5.7 Fused operations
--------------------

The shuffle-add operations ``vshadd``, ``vshadds`` and ``vshsubs`` shuffle va by
template b[5:0] exactly as ``vshuf`` does (section 5.6) and then add vb to, or
subtract it from, output element i at the grain. The fn field names vb. With
x the shuffled element and y element i of vb, the result is x + y modulo the
element width for ``vshadd``, sat(x + y) for ``vshadds`` and sat(x - y) for
``vshsubs``, where sat clamps to the signed range of the element. They read the
template memory as ``vshuf`` does, so a template write is seen by a shuffle-add
issued 4 or more cycles after it.

The add-shift operations ``vaddsh`` and ``vsubsh`` take a second operand b from
vb (``.vv``), a scalar register broadcast at the grain (``.vs``) or a BCQ pop
broadcast at the grain (``.vq``), as ``valu`` does. With a and b the signed
elements and s = fn the shift, each element is

  sat(floor((a + b + r) / 2^s)) for ``vaddsh`` and sat(floor((a - b + r) / 2^s))
  for ``vsubsh``, with r = 2^(s - 1) for s above 0 and r = 0 for s = 0,

computed on exact integers, so the sum never wraps before the shift, and the
result saturates at every shift. ``vsubsh.b`` of 127 and -128 by 1 gives 127.
The shift must be below the element width (8, 16 or 32 bits), so fn[4:3] must
be zero at byte grain and fn[4] at halfword grain, else the encoding is
illegal. Halfword elements are the two parts of a complex sample, so both
families serve complex data at grain 1. A scalar operand is broadcast at the
grain, so the ``.vs`` and ``.vq`` forms at grain 1 add its low halfword to both
parts, and a complex scalar operand needs the ``.vv`` form.

Both families write vd under the predicate vp at latency 4, are legal in V0
and V1 of any packet, tight mode or kernel, wherever ``vshuf`` and ``valu`` of the
same form are, and read every register that they name, vb of the shuffle-add
included, under the in-flight rule. Grain 3 is illegal.

Assembler syntax: ``vshadd.w v2, v4, v6, tm3``, ``vshadds.h v2, v4, v6, tm3``,
``vshsubs.b v2, v4, v6, tm3`` (vd, va, vb, template), ``vaddsh.h v2, v4, v6, 1``,
``vsubsh.w v2, v4, r5, 31``, ``vaddsh.b v2, v4, bcq, 0`` (vd, va, b, shift). The
form suffix may be written out, as in ``vaddsh.vs.h``.

5.8 Matrix register file
------------------------

The MMRF is a 16 x 16 array W of 32-bit words. With order g of 16, 8 or 4 it holds
(16 / g)^2 matrices. Matrix K lies in block row b = K div (16 / g). A row access
``mK.rJ`` reaches physical row b g + J in every lane, which is row J of every
matrix in that block row. A column access ``mK.cJ`` reaches W[b g + i][q g + J] in
lane q g + i. The MMRF has one write port and two read ports per cycle, and two
MMRF writes in one packet are a decode trap. J must be below g and K below
(16 / g)^2, else the operation is illegal. The check uses the order that applies
to the packet, so an ``mcfg`` counts for packets issued 6 or more cycles after
it. A packet may hold at most two MMRF reads (``mrd`` in V0 and V1, ``vst.m`` in
VL0 and VL1), and a third is an illegal encoding. At 4 lanes the MMRF is 4 x 4 and g is
4, 2 or 1.

Assembler syntax: ``valu.add.h v1, v2, v3``, ``vadds.h v1, v2, r5``,
``vcmp.lt.w vp2, v1, v2``, ``vcmac acc0, v4, v6``, ``vcmac.conj.sub acc1, v4, r5``,
``vcmul v2, v4, v6``, ``vcbfly.sc1.j v8, v4, v6``, ``vacc.rd v2, acc0, 15``,
``vshuf.h v6, v4, tm5``, ``vtm.wr tm5, v4``, ``mcfg 4x4``,
``mcol.rd v8, m2.c1``, ``mrow.wr m0.r3, v2``, ``vbfp.red0``, ``vred.add r4, v2``.

6 Vector Load-Store Slots (VL0, VL1)
====================================

The vector load-store slots use the formats of the following table.

======  ======  ======  ========  ======  ====  ======  ======  =======
Form    31:26   25:23   22:18     17:15   14    13:12   11:10   9:0
======  ======  ======  ========  ======  ====  ======  ======  =======
VRF     op      vp      vd / vs   va      pm    size    grain   imm10
======  ======  ======  ========  ======  ====  ======  ======  =======

======  ======  =====  ======  ======  ======  ====  ======  =======
Form    31:26   25     24:21   20:17   16:14   13    12:10   9:0
======  ======  =====  ======  ======  ======  ====  ======  =======
MMRF    op      col    K       J       va      pm    zero    imm10
======  ======  =====  ======  ======  ======  ====  ======  =======

======  ======  ======  ======  ==========
Form    31:26   25:18   17:15   14:0
======  ======  ======  ======  ==========
VAADD   op      zero    va      imm15
======  ======  ======  ======  ==========

The opcodes are listed in the following table.

======  ======  ======  ==================================================
Opcode  Name    Form    Operation
======  ======  ======  ==================================================
0x01    vld     VRF     vd = VMEM bytes at EA, latency 6
0x02    vst     VRF     VMEM bytes at EA = vs
0x03    vld.m   MMRF    MMRF row or column = VMEM bytes at EA, latency 6
0x04    vst.m   MMRF    VMEM bytes at EA = MMRF row or column
0x05    vaadd   VAADD   VA_ADDR[va] = VA_ADDR[va] + imm15, in its half
======  ======  ======  ==================================================

The effective address is EA = VA_ADDR[va] + imm10. Bit 17 of EA is bit 17 of
VA_ADDR[va], and bits [16:0] wrap inside the half. With pm set, VA_ADDR[va] is
updated after the access by its mode (memory map, section VAGU registers).

The size field gives the bytes accessed, counted from register byte 0: 64 (0),
32 (1), 16 (2) or 4 (3). A load writes only those bytes of vd, and a store writes
only those bytes of memory. The predicate then masks element by element at the
grain: an element is enabled when the predicate bit of its lowest byte is set.
Register byte k of an access at EA is memory byte EA + k within the half. The
MMRF forms move 64 bytes with no predicate.

Assembler syntax: ``vld.w v4, [va0+13]``, ``vld.h v4, [va1]+``,
``vst.w [va2+64], v5``, ``(vp1) vst.b [va2], v5``, ``vld.32.w v4, [va0+0]``,
``vld.m m2.r1, [va0+0]``, ``vst.m [va3]+, m0.c2``, ``vaadd va0, 64``.
