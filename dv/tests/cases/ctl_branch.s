; -----------------------------------------------------------------------------
; ctl_branch.s : branches, calls and returns
; -----------------------------------------------------------------------------

    movi r1, 0 || movi r2, 10
    movi r4, 3 || movi r5, 0
    br forward || addi r2, r2, 1
    addi r1, r1, 100
    addi r1, r1, 100
forward:
    addi r1, r1, 1

; call and return through the link register
    jal r63, subroutine || addi r2, r2, 2
    addi r1, r1, 2
    br over
    addi r1, r1, 300

subroutine:
    mov r3, r63 || addi r1, r1, 4
    jr r63 || addi r1, r1, 8
    addi r1, r1, 400

; counted backward branch
over:
    addi r4, r4, -1 || addi r5, r5, 7
    cmpi.ne p1, r4, 0
    (p1) br over

; jump through a computed register, and a branch to the next packet
    movi r6, target
    jr r6
    addi r1, r1, 500
target:
    br next
next:
    addi r7, r1, 0 || addi r8, r5, 0
    halt
