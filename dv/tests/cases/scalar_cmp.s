; -----------------------------------------------------------------------------
; scalar_cmp.s : compares, predicate logic and writes to p0
; -----------------------------------------------------------------------------

    movi r1, -5 || movi r2, 7
    movi r3, 7 || movi r4, 0

; register compares
    cmp.eq p1, r2, r3 || cmp.ne p2, r2, r3
    cmp.lt p3, r1, r2 || cmp.ge p4, r1, r2
    cmp.ltu p5, r1, r2 || cmp.geu p6, r1, r2
    cmp.lt p7, r2, r3 || cmp.ge p1, r2, r3

; immediate compares
    cmpi.eq p2, r2, 7 || cmpi.ne p3, r2, 7
    cmpi.lt p4, r1, -4 || cmpi.ge p5, r1, -5
    cmpi.ltu p6, r4, 1 || cmpi.geu p7, r1, 511

; predicate logic on known values: p1 = 1, p2 = 1, p3 = 0, p4 = 1
    pand p5, p1, p3 || por p6, p3, p4
    pxor p7, p1, p2 || pandn p3, p1, p3
    pandn p5, p2, p4 || por p6, p0, p3
    pxor p7, p0, p0 || pand p2, p0, p1

; a write to p0 is discarded
    cmp.ne p0, r1, r1
    pand p0, p3, p3
    (p0) addi r10, r4, 1 || (!p0) addi r11, r4, 2
    halt
