; -----------------------------------------------------------------------------
; scalar_pred.s : predicated scalar, load-store and control operations
; -----------------------------------------------------------------------------

    movi r1, 3 || movi r2, 5
    movi r3, 0x100 || movi r9, 0x55
    cmpi.eq p1, r1, 3 || cmpi.eq p2, r1, 4
    mov r10, r0 || mov r11, r0

; true, false and negated predicates in S0 and S1
    (p1) addi r10, r1, 10 || (p2) addi r11, r1, 20
    (!p1) addi r12, r1, 30 || (!p2) addi r13, r1, 40
    (p0) addi r14, r1, 50 || (!p0) addi r15, r1, 60
    (p2) mul r16, r1, r2 || (p1) sub r17, r2, r1
    (p1) mul r18, r1, r2

; predicated loads and stores
    (p1) stw r9, [r3+0]
    (p2) stw r1, [r3+4]
    (!p2) sth r2, [r3+8]
    (p2) ldw r19, [r3+0]
    (p1) ldw r20, [r3+0]

; predicated compares leave the predicate alone when false
    (p2) cmpi.eq p3, r1, 3 || (p1) cmpi.eq p4, r1, 3
    (!p1) pand p5, p1, p1
    nop

; predicated branches
    (p2) br skipped || mov r21, r20
    (p1) br taken
    addi r22, r0, 1
skipped:
    addi r23, r0, 2
taken:
    (!p1) halt
    addi r24, r0, 3
    halt
.data 0x10100
.word 0x11111111, 0x22222222, 0x33333333, 0x44444444
.check 0x10100 16
